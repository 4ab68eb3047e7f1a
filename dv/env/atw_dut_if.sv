// Signals of one atw_ptp instance

`include "atw_defs.vh"

interface atw_dut_if #(
    parameter NP = 4,
    parameter ND = 4
) (
    input logic clk
);
  logic                        rst_n;

  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [15:0]                 paddr;
  logic [31:0]                 pwdata;
  logic [3:0]                  pstrb;
  logic [2:0]                  pprot;
  logic [31:0]                 prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  logic [NP-1:0]               port_link_up;
  logic [NP-1:0]               port_speed;

  logic [NP-1:0]               phy_rx_valid;
  logic [NP*16-1:0]            phy_rx_data;
  logic [NP-1:0]               phy_rx_sof;
  logic [NP-1:0]               phy_rx_eof;
  logic [NP-1:0]               phy_rx_odd;
  logic [NP-1:0]               phy_rx_err;
  logic [NP*4-1:0]             phy_rx_phase;

  logic [NP-1:0]               mac_rx_valid;
  logic [NP*16-1:0]            mac_rx_data;
  logic [NP-1:0]               mac_rx_sof;
  logic [NP-1:0]               mac_rx_eof;
  logic [NP-1:0]               mac_rx_odd;
  logic [NP-1:0]               mac_rx_err;
  logic [NP*`ATW_TS_W-1:0]     mac_rx_ts;

  logic [NP-1:0]               mac_tx_valid;
  logic [NP*16-1:0]            mac_tx_data;
  logic [NP-1:0]               mac_tx_sof;
  logic [NP-1:0]               mac_tx_eof;
  logic [NP-1:0]               mac_tx_odd;
  logic [NP-1:0]               mac_tx_err;
  logic [NP-1:0]               mac_tx_ready;
  logic [NP-1:0]               mac_tx_transit;
  logic [NP*`ATW_TS_W-1:0]     mac_tx_ts;
  logic [NP*3-1:0]             mac_tx_in_port;
  logic [NP-1:0]               mac_tx_sw_req;
  logic [NP*16-1:0]            mac_tx_sw_tag;

  logic [NP-1:0]               phy_tx_valid;
  logic [NP*16-1:0]            phy_tx_data;
  logic [NP-1:0]               phy_tx_sof;
  logic [NP-1:0]               phy_tx_eof;
  logic [NP-1:0]               phy_tx_odd;
  logic [NP-1:0]               phy_tx_err;
  logic [NP-1:0]               phy_tx_ready;
  logic [NP-1:0]               phy_tx_phase_valid;
  logic [NP*4-1:0]             phy_tx_phase;

  logic                        pps_in;
  logic [3:0]                  event_in;
  logic [3:0]                  periodic_out;
  logic [NP-1:0]               gate_start;
  logic [NP*4-1:0]             gate_phase;

  logic [ND*`ATW_SEC_W-1:0]    tod_sec;
  logic [ND*`ATW_NS_W-1:0]     tod_ns;
  logic [ND*`ATW_TS_FRAC_W-1:0] tod_frac;
  logic [ND*`ATW_EPOCH_W-1:0]  tod_epoch;
endinterface
