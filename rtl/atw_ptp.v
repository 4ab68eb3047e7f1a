// Atwater-PTP top level

`include "atw_defs.vh"

module atw_ptp #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4,
    parameter FIFO_DEPTH  = 16
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ATW_REG_ADDR_W-1:0] s_apb_paddr,
    input  wire [`ATW_REG_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`ATW_REG_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,

    // Port status
    input wire [NUM_PORTS-1:0] port_link_up,
    input wire [NUM_PORTS-1:0] port_speed,

    // PHY RX, from the PHY adapters
    input wire [             NUM_PORTS-1:0] s_phy_rx_valid,
    input wire [ NUM_PORTS*`ATW_BEAT_W-1:0] s_phy_rx_data,
    input wire [             NUM_PORTS-1:0] s_phy_rx_sof,
    input wire [             NUM_PORTS-1:0] s_phy_rx_eof,
    input wire [             NUM_PORTS-1:0] s_phy_rx_odd,
    input wire [             NUM_PORTS-1:0] s_phy_rx_err,
    input wire [NUM_PORTS*`ATW_PHASE_W-1:0] s_phy_rx_phase,

    // MAC RX, to the MACs
    output wire [            NUM_PORTS-1:0] m_mac_rx_valid,
    output wire [NUM_PORTS*`ATW_BEAT_W-1:0] m_mac_rx_data,
    output wire [            NUM_PORTS-1:0] m_mac_rx_sof,
    output wire [            NUM_PORTS-1:0] m_mac_rx_eof,
    output wire [            NUM_PORTS-1:0] m_mac_rx_odd,
    output wire [            NUM_PORTS-1:0] m_mac_rx_err,
    output wire [  NUM_PORTS*`ATW_TS_W-1:0] m_mac_rx_ts,

    // MAC TX, from the MACs
    input  wire [            NUM_PORTS-1:0] s_mac_tx_valid,
    input  wire [NUM_PORTS*`ATW_BEAT_W-1:0] s_mac_tx_data,
    input  wire [            NUM_PORTS-1:0] s_mac_tx_sof,
    input  wire [            NUM_PORTS-1:0] s_mac_tx_eof,
    input  wire [            NUM_PORTS-1:0] s_mac_tx_odd,
    input  wire [            NUM_PORTS-1:0] s_mac_tx_err,
    output wire [            NUM_PORTS-1:0] s_mac_tx_ready,
    input  wire [            NUM_PORTS-1:0] s_mac_tx_transit,
    input  wire [  NUM_PORTS*`ATW_TS_W-1:0] s_mac_tx_ts,
    input  wire [NUM_PORTS*`ATW_PORT_W-1:0] s_mac_tx_in_port,
    input  wire [            NUM_PORTS-1:0] s_mac_tx_sw_req,
    input  wire [         NUM_PORTS*16-1:0] s_mac_tx_sw_tag,

    // PHY TX, to the PHY adapters
    output wire [             NUM_PORTS-1:0] m_phy_tx_valid,
    output wire [ NUM_PORTS*`ATW_BEAT_W-1:0] m_phy_tx_data,
    output wire [             NUM_PORTS-1:0] m_phy_tx_sof,
    output wire [             NUM_PORTS-1:0] m_phy_tx_eof,
    output wire [             NUM_PORTS-1:0] m_phy_tx_odd,
    output wire [             NUM_PORTS-1:0] m_phy_tx_err,
    input  wire [             NUM_PORTS-1:0] m_phy_tx_ready,
    input  wire [             NUM_PORTS-1:0] m_phy_tx_phase_valid,
    input  wire [NUM_PORTS*`ATW_PHASE_W-1:0] m_phy_tx_phase,

    // Timing I/O
    input  wire                              pps_in,
    input  wire [                       3:0] event_in,
    output wire [                       3:0] periodic_out,
    output wire [             NUM_PORTS-1:0] gate_start,
    output wire [NUM_PORTS*`ATW_PHASE_W-1:0] gate_phase,

    // Time of day per domain
    output wire [    NUM_DOMAINS*`ATW_SEC_W-1:0] tod_sec,
    output wire [     NUM_DOMAINS*`ATW_NS_W-1:0] tod_ns,
    output wire [NUM_DOMAINS*`ATW_TS_FRAC_W-1:0] tod_frac,
    output wire [  NUM_DOMAINS*`ATW_EPOCH_W-1:0] tod_epoch
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NUM_MUL = `ATW_MUL_EDIT0 + NUM_PORTS;
    localparam NUM_DIV = `ATW_NUM_DIV;
    localparam PW = `ATW_PORT_W;
    localparam EW = `ATW_EPOCH_W;
    localparam NC = `ATW_NUM_CLASSES;
    localparam WW = `ATW_DESC_WORD_W;
    localparam QW = `ATW_TXREQ_W;
    localparam TSW = `ATW_TRACE_SLOT_W;
    localparam RW = `ATW_REC_W;
    localparam TAGW = `ATW_ARITH_TAG_W;
    localparam NUM_UNITS = 7 + NUM_PORTS;
    localparam AW = `ATW_REG_ADDR_W;
    localparam DW = `ATW_REG_DATA_W;

    // Units on the register bus, each at the window 0x400 x (index + 1)
    localparam UNIT_CLK = 0;
    localparam UNIT_SERVO = 1;
    localparam UNIT_SYNC = 2;
    localparam UNIT_BMCA = 3;
    localparam UNIT_PDELAY = 4;
    localparam UNIT_MON = 5;
    localparam UNIT_IO = 6;
    localparam UNIT_PORT0 = 7;

    // Register bus of each unit
    wire [                   NUM_UNITS-1:0] unit_valid;
    wire [                   NUM_UNITS-1:0] unit_write;
    wire [                NUM_UNITS*AW-1:0] unit_addr;
    wire [                NUM_UNITS*DW-1:0] unit_wdata;
    wire [                NUM_UNITS*DW-1:0] unit_rdata;
    wire [                   NUM_UNITS-1:0] unit_hit;

    // Global configuration and resets
    wire [                `ATW_CLKID_W-1:0] cfg_clock_id;
    wire                                    cfg_clock_id_set;
    wire [                          ND-1:0] cfg_dom_enable;
    wire [                        ND*8-1:0] cfg_dom_number;
    wire [                        ND*4-1:0] cfg_dom_major_sdo;
    wire [                        ND*8-1:0] cfg_dom_minor_sdo;
    wire [                          NP-1:0] port_rst;
    wire [                          ND-1:0] dom_rst;
    wire [                       NP*EW-1:0] port_epoch;
    wire [                       ND*EW-1:0] dom_epoch;

    // Interrupt sources
    wire [                  `ATW_IRQ_W-1:0] irq_clk;
    wire [                  `ATW_IRQ_W-1:0] irq_pdelay;
    wire [                  `ATW_IRQ_W-1:0] irq_sync;
    wire [                  `ATW_IRQ_W-1:0] irq_servo;
    wire [                  `ATW_IRQ_W-1:0] irq_bmca;
    wire [                  `ATW_IRQ_W-1:0] irq_mon;
    wire [                  `ATW_IRQ_W-1:0] irq_io;
    wire [               NP*`ATW_IRQ_W-1:0] irq_port;
    reg  [                  `ATW_IRQ_W-1:0] irq_event;

    // Clock broadcast
    wire [                 `ATW_TIME_W-1:0] local_time;
    wire [              ND*`ATW_TIME_W-1:0] dom_time;
    wire [                       ND*EW-1:0] dom_step_epoch;
    wire [                          ND-1:0] dom_stepped;
    wire [                          ND-1:0] dom_rst_rise;

    // Clock commands from the servo
    wire                                    clk_cmd_valid;
    wire [                  `ATW_DOM_W-1:0] clk_cmd_dom;
    wire [                `ATW_CLKOP_W-1:0] clk_cmd_op;
    wire [                 `ATW_TIME_W-1:0] clk_cmd_value;

    // Arithmetic engine clients
    wire [                     NUM_MUL-1:0] mul_req_valid;
    wire [                     NUM_MUL-1:0] mul_req_ready;
    wire [        NUM_MUL*`ATW_MUL_A_W-1:0] mul_req_a;
    wire [        NUM_MUL*`ATW_MUL_B_W-1:0] mul_req_b;
    wire [                NUM_MUL*TAGW-1:0] mul_req_tag;
    wire [                     NUM_MUL-1:0] mul_rsp_valid;
    wire [                `ATW_MUL_P_W-1:0] mul_rsp_product;
    wire [                        TAGW-1:0] mul_rsp_tag;
    wire [                     NUM_DIV-1:0] div_req_valid;
    wire [                     NUM_DIV-1:0] div_req_ready;
    wire [        NUM_DIV*`ATW_DIV_N_W-1:0] div_req_num;
    wire [        NUM_DIV*`ATW_DIV_D_W-1:0] div_req_den;
    wire [                NUM_DIV*TAGW-1:0] div_req_tag;
    wire [                     NUM_DIV-1:0] div_rsp_valid;
    wire [                `ATW_DIV_Q_W-1:0] div_rsp_quot;
    wire [                `ATW_DIV_D_W-1:0] div_rsp_rem;
    wire                                    div_rsp_ovf;
    wire [                        TAGW-1:0] div_rsp_tag;

    // Descriptors per port and class
    wire [                       NP*NC-1:0] desc_valid;
    wire [                       NP*NC-1:0] desc_req;
    wire [                       NP*NC-1:0] desc_grant;
    wire [                       NP*NC-1:0] desc_word_valid;
    wire [                       NP*WW-1:0] desc_word_data;
    wire [                          NP-1:0] desc_word_last;
    wire [                          NP-1:0] desc_word_drop;
    wire [                       NC*NP-1:0] class_valid;
    wire [                       NC*NP-1:0] class_req;
    wire [                       NC*NP-1:0] class_grant;
    wire [                       NC*NP-1:0] class_word_valid;

    // TX requests per port and line
    wire [             NP*`ATW_NUM_TXQ-1:0] txq_valid;
    wire [             NP*`ATW_NUM_TXQ-1:0] txq_valid_held;
    wire [          NP*`ATW_NUM_TXQ*QW-1:0] txq_data;
    wire [             NP*`ATW_NUM_TXQ-1:0] txq_ready;
    wire [                          NP-1:0] pd_resp_valid;
    wire [                       NP*QW-1:0] pd_resp_data;
    wire [                          NP-1:0] pd_resp_ready;
    wire [                          NP-1:0] pd_rfu_valid;
    wire [                       NP*QW-1:0] pd_rfu_data;
    wire [                          NP-1:0] pd_rfu_ready;
    wire [                          NP-1:0] pd_req_valid;
    wire [                       NP*QW-1:0] pd_req_data;
    wire [                          NP-1:0] pd_req_ready;
    wire [                          NP-1:0] sy_sync_valid;
    wire [                       NP*QW-1:0] sy_sync_data;
    wire [                          NP-1:0] sy_sync_ready;
    wire [                          NP-1:0] sy_fu_valid;
    wire [                       NP*QW-1:0] sy_fu_data;
    wire [                          NP-1:0] sy_fu_ready;
    wire [                          NP-1:0] bm_ann_valid;
    wire [                       NP*QW-1:0] bm_ann_data;
    wire [                          NP-1:0] bm_ann_ready;
    wire [                          NP-1:0] bm_sig_valid;
    wire [                       NP*QW-1:0] bm_sig_data;
    wire [                          NP-1:0] bm_sig_ready;

    // Body writes of the engines, steered to the port each names
    wire [            `ATW_NUM_ENGINES-1:0] eng_body_valid;
    wire [`ATW_NUM_ENGINES*`ATW_PORT_W-1:0] eng_body_port;
    wire [ `ATW_NUM_ENGINES*`ATW_BWR_W-1:0] eng_body_data;
    wire [            `ATW_NUM_ENGINES-1:0] eng_body_ready;
    wire [         NP*`ATW_NUM_ENGINES-1:0] body_valid;
    wire [         NP*`ATW_NUM_ENGINES-1:0] body_ready;

    // Two-step egress records per port, steered by handle
    wire [         NP*`ATW_NUM_ENGINES-1:0] rec_valid;
    wire [                       NP*RW-1:0] rec_data;
    wire [         NP*`ATW_NUM_ENGINES-1:0] rec_ready;
    wire [                          NP-1:0] pd_rec_valid;
    wire [                          NP-1:0] pd_rec_ready;
    wire [                          NP-1:0] sy_rec_valid;
    wire [                          NP-1:0] sy_rec_ready;

    // PathTrace store
    wire [                          NP-1:0] tr_alloc_req;
    wire [                          NP-1:0] tr_alloc_grant;
    wire [                      NP*TSW-1:0] tr_alloc_slot;
    wire [                          NP-1:0] tr_wr_valid;
    wire [                      NP*TSW-1:0] tr_wr_slot;
    wire [                        NP*6-1:0] tr_wr_index;
    wire [                       NP*64-1:0] tr_wr_data;
    wire [                          NP-1:0] tr_done_valid;
    wire [                      NP*TSW-1:0] tr_done_slot;
    wire [                          NP-1:0] tr_done_keep;
    wire [                          NP-1:0] tr_rd_valid;
    wire [                          NP-1:0] tr_rd_ready;
    wire [                       NP*PW-1:0] tr_rd_port;
    wire [                      NP*TSW-1:0] tr_rd_slot;
    wire [                        NP*6-1:0] tr_rd_index;
    wire [                          NP-1:0] tr_rsp_valid;
    wire [                       NP*64-1:0] tr_rsp_data;
    wire [                          NP-1:0] tr_hold_valid;
    wire [                       NP*PW-1:0] tr_hold_port;
    wire [                      NP*TSW-1:0] tr_hold_slot;
    wire [                          NP-1:0] tr_hold_set;
    wire [                          NP-1:0] tr_post_valid;
    wire [                       NP*PW-1:0] tr_post_port;
    wire [                      NP*TSW-1:0] tr_post_slot;
    wire                                    bm_tr_valid;
    wire [                          PW-1:0] bm_tr_port;
    wire [                         TSW-1:0] bm_tr_slot;
    wire [                  `ATW_DOM_W-1:0] bm_tr_dom;
    wire                                    bm_tr_commit;

    // Protocol state shared between engines
    wire [               NP*`ATW_IVL_W-1:0] pd_link_delay;
    wire [              NP*`ATW_RATE_W-1:0] pd_nrr;
    wire [              ND*`ATW_RATE_W-1:0] dom_rate_ratio;
    wire [                          NP-1:0] pd_as_capable;
    wire [           ND*NP*`ATW_ROLE_W-1:0] bmca_role;
    wire [                          ND-1:0] bmca_is_gm;
    wire [                          ND-1:0] sync_loss;
    wire [                          ND-1:0] servo_unusable;
    wire [                          ND-1:0] sync_uncertain;
    wire [                          NP-1:0] one_step_rx_cfg;
    wire [                       ND*NP-1:0] nbr_one_step_rx;
    wire [             ND*`ATW_SERVO_W-1:0] servo_state;

    // Offset samples
    wire                                    smp_valid;
    wire [                  `ATW_SMP_W-1:0] smp_data;
    wire                                    smp_ready;
    wire                                    mon_smp_valid;
    wire [                  `ATW_DOM_W-1:0] mon_smp_dom;
    wire [                  `ATW_IVL_W-1:0] mon_smp_offset;

    genvar p;
    genvar e;
    genvar c;
    integer u;

    // Merge interrupt sources
    always @(*) begin
        irq_event = irq_clk | irq_pdelay | irq_sync | irq_servo | irq_bmca | irq_mon | irq_io;
        for (u = 0; u < NP; u = u + 1) begin
            irq_event = irq_event | irq_port[u*`ATW_IRQ_W+:`ATW_IRQ_W];
        end
    end

    atw_regs #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS),
        .FIFO_DEPTH (FIFO_DEPTH),
        .NUM_UNITS  (NUM_UNITS)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_apb_psel       (s_apb_psel),
        .s_apb_penable    (s_apb_penable),
        .s_apb_pwrite     (s_apb_pwrite),
        .s_apb_paddr      (s_apb_paddr),
        .s_apb_pwdata     (s_apb_pwdata),
        .s_apb_pstrb      (s_apb_pstrb),
        .s_apb_pprot      (s_apb_pprot),
        .s_apb_prdata     (s_apb_prdata),
        .s_apb_pready     (s_apb_pready),
        .s_apb_pslverr    (s_apb_pslverr),
        .irq              (irq),
        .unit_valid       (unit_valid),
        .unit_write       (unit_write),
        .unit_addr        (unit_addr),
        .unit_wdata       (unit_wdata),
        .unit_rdata       (unit_rdata),
        .unit_hit         (unit_hit),
        .port_link_up     (port_link_up),
        .irq_event        (irq_event),
        .cfg_clock_id     (cfg_clock_id),
        .cfg_clock_id_set (cfg_clock_id_set),
        .cfg_dom_enable   (cfg_dom_enable),
        .cfg_dom_number   (cfg_dom_number),
        .cfg_dom_major_sdo(cfg_dom_major_sdo),
        .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
        .port_rst         (port_rst),
        .dom_rst          (dom_rst),
        .dom_rst_rise     (dom_rst_rise),
        .port_epoch       (port_epoch),
        .dom_epoch        (dom_epoch)
    );

    atw_clk #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_clk (
        .clk           (clk),
        .rst_n         (rst_n),
        .dom_rst       (dom_rst),
        .reg_valid     (unit_valid[UNIT_CLK]),
        .reg_write     (unit_write[UNIT_CLK]),
        .reg_addr      (unit_addr[UNIT_CLK*AW+:AW]),
        .reg_wdata     (unit_wdata[UNIT_CLK*DW+:DW]),
        .reg_rdata     (unit_rdata[UNIT_CLK*DW+:DW]),
        .reg_hit       (unit_hit[UNIT_CLK]),
        .cmd_valid     (clk_cmd_valid),
        .cmd_dom       (clk_cmd_dom),
        .cmd_op        (clk_cmd_op),
        .cmd_value     (clk_cmd_value),
        .local_time    (local_time),
        .dom_time      (dom_time),
        .dom_step_epoch(dom_step_epoch),
        .dom_stepped   (dom_stepped),
        .tod_sec       (tod_sec),
        .tod_ns        (tod_ns),
        .tod_frac      (tod_frac),
        .tod_epoch     (tod_epoch),
        .irq_event     (irq_clk)
    );

    atw_arith #(
        .NUM_MUL(NUM_MUL),
        .NUM_DIV(NUM_DIV)
    ) u_arith (
        .clk            (clk),
        .rst_n          (rst_n),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .div_req_valid  (div_req_valid),
        .div_req_ready  (div_req_ready),
        .div_req_num    (div_req_num),
        .div_req_den    (div_req_den),
        .div_req_tag    (div_req_tag),
        .div_rsp_valid  (div_rsp_valid),
        .div_rsp_quot   (div_rsp_quot),
        .div_rsp_rem    (div_rsp_rem),
        .div_rsp_ovf    (div_rsp_ovf),
        .div_rsp_tag    (div_rsp_tag)
    );

    atw_pdelay #(
        .NUM_PORTS(NUM_PORTS)
    ) u_pdelay (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .port_epoch     (port_epoch),
        .reg_valid      (unit_valid[UNIT_PDELAY]),
        .reg_write      (unit_write[UNIT_PDELAY]),
        .reg_addr       (unit_addr[UNIT_PDELAY*AW+:AW]),
        .reg_wdata      (unit_wdata[UNIT_PDELAY*DW+:DW]),
        .reg_rdata      (unit_rdata[UNIT_PDELAY*DW+:DW]),
        .reg_hit        (unit_hit[UNIT_PDELAY]),
        .cfg_clock_id   (cfg_clock_id),
        .desc_valid     (class_valid[`ATW_CLASS_PDELAY*NP+:NP]),
        .desc_req       (class_req[`ATW_CLASS_PDELAY*NP+:NP]),
        .desc_grant     (class_grant[`ATW_CLASS_PDELAY*NP+:NP]),
        .desc_word_valid(class_word_valid[`ATW_CLASS_PDELAY*NP+:NP]),
        .desc_word_data (desc_word_data),
        .desc_word_last (desc_word_last),
        .desc_word_drop (desc_word_drop),
        .rec_valid      (pd_rec_valid),
        .rec_data       (rec_data),
        .rec_ready      (pd_rec_ready),
        .resp_valid     (pd_resp_valid),
        .resp_data      (pd_resp_data),
        .resp_ready     (pd_resp_ready),
        .rfu_valid      (pd_rfu_valid),
        .rfu_data       (pd_rfu_data),
        .rfu_ready      (pd_rfu_ready),
        .body_valid     (eng_body_valid[`ATW_ENG_PDELAY]),
        .body_port      (eng_body_port[`ATW_ENG_PDELAY*`ATW_PORT_W+:`ATW_PORT_W]),
        .body_data      (eng_body_data[`ATW_ENG_PDELAY*`ATW_BWR_W+:`ATW_BWR_W]),
        .body_ready     (eng_body_ready[`ATW_ENG_PDELAY]),
        .req_valid      (pd_req_valid),
        .req_data       (pd_req_data),
        .req_ready      (pd_req_ready),
        .mul_req_valid  (mul_req_valid[`ATW_MUL_PDELAY]),
        .mul_req_ready  (mul_req_ready[`ATW_MUL_PDELAY]),
        .mul_req_a      (mul_req_a[`ATW_MUL_PDELAY*`ATW_MUL_A_W+:`ATW_MUL_A_W]),
        .mul_req_b      (mul_req_b[`ATW_MUL_PDELAY*`ATW_MUL_B_W+:`ATW_MUL_B_W]),
        .mul_req_tag    (mul_req_tag[`ATW_MUL_PDELAY*TAGW+:TAGW]),
        .mul_rsp_valid  (mul_rsp_valid[`ATW_MUL_PDELAY]),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .div_req_valid  (div_req_valid[`ATW_DIV_PDELAY]),
        .div_req_ready  (div_req_ready[`ATW_DIV_PDELAY]),
        .div_req_num    (div_req_num[`ATW_DIV_PDELAY*`ATW_DIV_N_W+:`ATW_DIV_N_W]),
        .div_req_den    (div_req_den[`ATW_DIV_PDELAY*`ATW_DIV_D_W+:`ATW_DIV_D_W]),
        .div_req_tag    (div_req_tag[`ATW_DIV_PDELAY*TAGW+:TAGW]),
        .div_rsp_valid  (div_rsp_valid[`ATW_DIV_PDELAY]),
        .div_rsp_quot   (div_rsp_quot),
        .div_rsp_rem    (div_rsp_rem),
        .div_rsp_ovf    (div_rsp_ovf),
        .div_rsp_tag    (div_rsp_tag),
        .link_delay     (pd_link_delay),
        .nrr            (pd_nrr),
        .as_capable     (pd_as_capable),
        .irq_event      (irq_pdelay)
    );

    atw_sync #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_sync (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst),
        .port_epoch       (port_epoch),
        .dom_rst          (dom_rst),
        .dom_epoch        (dom_epoch),
        .reg_valid        (unit_valid[UNIT_SYNC]),
        .reg_write        (unit_write[UNIT_SYNC]),
        .reg_addr         (unit_addr[UNIT_SYNC*AW+:AW]),
        .reg_wdata        (unit_wdata[UNIT_SYNC*DW+:DW]),
        .reg_rdata        (unit_rdata[UNIT_SYNC*DW+:DW]),
        .reg_hit          (unit_hit[UNIT_SYNC]),
        .cfg_dom_number   (cfg_dom_number),
        .cfg_dom_major_sdo(cfg_dom_major_sdo),
        .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
        .dom_step_epoch   (dom_step_epoch),
        .desc_valid       (class_valid[`ATW_CLASS_SYNC*NP+:NP]),
        .desc_req         (class_req[`ATW_CLASS_SYNC*NP+:NP]),
        .desc_grant       (class_grant[`ATW_CLASS_SYNC*NP+:NP]),
        .desc_word_valid  (class_word_valid[`ATW_CLASS_SYNC*NP+:NP]),
        .desc_word_data   (desc_word_data),
        .desc_word_last   (desc_word_last),
        .desc_word_drop   (desc_word_drop),
        .rec_valid        (sy_rec_valid),
        .rec_data         (rec_data),
        .rec_ready        (sy_rec_ready),
        .sync_valid       (sy_sync_valid),
        .sync_data        (sy_sync_data),
        .sync_ready       (sy_sync_ready),
        .fu_valid         (sy_fu_valid),
        .fu_data          (sy_fu_data),
        .fu_ready         (sy_fu_ready),
        .body_valid       (eng_body_valid[`ATW_ENG_SYNC]),
        .body_port        (eng_body_port[`ATW_ENG_SYNC*`ATW_PORT_W+:`ATW_PORT_W]),
        .body_data        (eng_body_data[`ATW_ENG_SYNC*`ATW_BWR_W+:`ATW_BWR_W]),
        .body_ready       (eng_body_ready[`ATW_ENG_SYNC]),
        .link_delay       (pd_link_delay),
        .nrr              (pd_nrr),
        .as_capable       (pd_as_capable),
        .role             (bmca_role),
        .is_gm            (bmca_is_gm),
        .one_step_rx_cfg  (one_step_rx_cfg),
        .nbr_one_step_rx  (nbr_one_step_rx),
        .dom_rate_ratio   (dom_rate_ratio),
        .mul_req_valid    (mul_req_valid[`ATW_MUL_SYNC]),
        .mul_req_ready    (mul_req_ready[`ATW_MUL_SYNC]),
        .mul_req_a        (mul_req_a[`ATW_MUL_SYNC*`ATW_MUL_A_W+:`ATW_MUL_A_W]),
        .mul_req_b        (mul_req_b[`ATW_MUL_SYNC*`ATW_MUL_B_W+:`ATW_MUL_B_W]),
        .mul_req_tag      (mul_req_tag[`ATW_MUL_SYNC*TAGW+:TAGW]),
        .mul_rsp_valid    (mul_rsp_valid[`ATW_MUL_SYNC]),
        .mul_rsp_product  (mul_rsp_product),
        .mul_rsp_tag      (mul_rsp_tag),
        .smp_valid        (smp_valid),
        .smp_data         (smp_data),
        .smp_ready        (smp_ready),
        .sync_loss        (sync_loss),
        .irq_event        (irq_sync)
    );

    atw_servo #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_servo (
        .clk            (clk),
        .rst_n          (rst_n),
        .dom_rst        (dom_rst),
        .dom_epoch      (dom_epoch),
        .reg_valid      (unit_valid[UNIT_SERVO]),
        .reg_write      (unit_write[UNIT_SERVO]),
        .reg_addr       (unit_addr[UNIT_SERVO*AW+:AW]),
        .reg_wdata      (unit_wdata[UNIT_SERVO*DW+:DW]),
        .reg_rdata      (unit_rdata[UNIT_SERVO*DW+:DW]),
        .reg_hit        (unit_hit[UNIT_SERVO]),
        .dom_step_epoch (dom_step_epoch),
        .smp_valid      (smp_valid),
        .smp_data       (smp_data),
        .smp_ready      (smp_ready),
        .sync_loss      (sync_loss),
        .sync_uncertain (sync_uncertain),
        .cmd_valid      (clk_cmd_valid),
        .cmd_dom        (clk_cmd_dom),
        .cmd_op         (clk_cmd_op),
        .cmd_value      (clk_cmd_value),
        .mul_req_valid  (mul_req_valid[`ATW_MUL_SERVO]),
        .mul_req_ready  (mul_req_ready[`ATW_MUL_SERVO]),
        .mul_req_a      (mul_req_a[`ATW_MUL_SERVO*`ATW_MUL_A_W+:`ATW_MUL_A_W]),
        .mul_req_b      (mul_req_b[`ATW_MUL_SERVO*`ATW_MUL_B_W+:`ATW_MUL_B_W]),
        .mul_req_tag    (mul_req_tag[`ATW_MUL_SERVO*TAGW+:TAGW]),
        .mul_rsp_valid  (mul_rsp_valid[`ATW_MUL_SERVO]),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .mon_smp_valid  (mon_smp_valid),
        .mon_smp_dom    (mon_smp_dom),
        .mon_smp_offset (mon_smp_offset),
        .state          (servo_state),
        .unusable       (servo_unusable),
        .irq_event      (irq_servo)
    );

    atw_bmca #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_bmca (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst),
        .port_epoch       (port_epoch),
        .dom_rst          (dom_rst),
        .dom_epoch        (dom_epoch),
        .reg_valid        (unit_valid[UNIT_BMCA]),
        .reg_write        (unit_write[UNIT_BMCA]),
        .reg_addr         (unit_addr[UNIT_BMCA*AW+:AW]),
        .reg_wdata        (unit_wdata[UNIT_BMCA*DW+:DW]),
        .reg_rdata        (unit_rdata[UNIT_BMCA*DW+:DW]),
        .reg_hit          (unit_hit[UNIT_BMCA]),
        .cfg_clock_id     (cfg_clock_id),
        .cfg_dom_number   (cfg_dom_number),
        .cfg_dom_major_sdo(cfg_dom_major_sdo),
        .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
        .desc_valid       (class_valid[`ATW_CLASS_ANNOUNCE*NP+:NP]),
        .desc_req         (class_req[`ATW_CLASS_ANNOUNCE*NP+:NP]),
        .desc_grant       (class_grant[`ATW_CLASS_ANNOUNCE*NP+:NP]),
        .desc_word_valid  (class_word_valid[`ATW_CLASS_ANNOUNCE*NP+:NP]),
        .desc_word_data   (desc_word_data),
        .desc_word_last   (desc_word_last),
        .desc_word_drop   (desc_word_drop),
        .ann_valid        (bm_ann_valid),
        .ann_data         (bm_ann_data),
        .ann_ready        (bm_ann_ready),
        .sig_valid        (bm_sig_valid),
        .sig_data         (bm_sig_data),
        .sig_ready        (bm_sig_ready),
        .body_valid       (eng_body_valid[`ATW_ENG_BMCA]),
        .body_port        (eng_body_port[`ATW_ENG_BMCA*`ATW_PORT_W+:`ATW_PORT_W]),
        .body_data        (eng_body_data[`ATW_ENG_BMCA*`ATW_BWR_W+:`ATW_BWR_W]),
        .body_ready       (eng_body_ready[`ATW_ENG_BMCA]),
        .tr_valid         (bm_tr_valid),
        .tr_port          (bm_tr_port),
        .tr_slot          (bm_tr_slot),
        .tr_dom           (bm_tr_dom),
        .tr_commit        (bm_tr_commit),
        .as_capable       (pd_as_capable),
        .sync_loss        (sync_loss),
        .servo_unusable   (servo_unusable),
        .one_step_rx_cfg  (one_step_rx_cfg),
        .nbr_one_step_rx  (nbr_one_step_rx),
        .sync_uncertain   (sync_uncertain),
        .role             (bmca_role),
        .is_gm            (bmca_is_gm),
        .irq_event        (irq_bmca)
    );

    atw_trace #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_trace (
        .clk        (clk),
        .rst_n      (rst_n),
        .port_rst   (port_rst),
        .alloc_req  (tr_alloc_req),
        .alloc_grant(tr_alloc_grant),
        .alloc_slot (tr_alloc_slot),
        .wr_valid   (tr_wr_valid),
        .wr_slot    (tr_wr_slot),
        .wr_index   (tr_wr_index),
        .wr_data    (tr_wr_data),
        .done_valid (tr_done_valid),
        .done_slot  (tr_done_slot),
        .done_keep  (tr_done_keep),
        .rd_valid   (tr_rd_valid),
        .rd_ready   (tr_rd_ready),
        .rd_port    (tr_rd_port),
        .rd_slot    (tr_rd_slot),
        .rd_index   (tr_rd_index),
        .rsp_valid  (tr_rsp_valid),
        .rsp_data   (tr_rsp_data),
        .hold_valid (tr_hold_valid),
        .hold_port  (tr_hold_port),
        .hold_slot  (tr_hold_slot),
        .hold_set   (tr_hold_set),
        .post_valid (tr_post_valid),
        .post_port  (tr_post_port),
        .post_slot  (tr_post_slot),
        .bm_valid   (bm_tr_valid),
        .bm_port    (bm_tr_port),
        .bm_slot    (bm_tr_slot),
        .bm_dom     (bm_tr_dom),
        .bm_commit  (bm_tr_commit)
    );

    atw_mon #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_mon (
        .clk           (clk),
        .rst_n         (rst_n),
        .dom_rst       (dom_rst),
        .reg_valid     (unit_valid[UNIT_MON]),
        .reg_write     (unit_write[UNIT_MON]),
        .reg_addr      (unit_addr[UNIT_MON*AW+:AW]),
        .reg_wdata     (unit_wdata[UNIT_MON*DW+:DW]),
        .reg_rdata     (unit_rdata[UNIT_MON*DW+:DW]),
        .reg_hit       (unit_hit[UNIT_MON]),
        .dom_time      (dom_time),
        .dom_step_epoch(dom_step_epoch),
        .pps_in        (pps_in),
        .smp_valid     (mon_smp_valid),
        .smp_dom       (mon_smp_dom),
        .smp_offset    (mon_smp_offset),
        .irq_event     (irq_mon)
    );

    atw_io #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS),
        .FIFO_DEPTH (FIFO_DEPTH)
    ) u_io (
        .clk           (clk),
        .rst_n         (rst_n),
        .dom_rst       (dom_rst),
        .reg_valid     (unit_valid[UNIT_IO]),
        .reg_write     (unit_write[UNIT_IO]),
        .reg_addr      (unit_addr[UNIT_IO*AW+:AW]),
        .reg_wdata     (unit_wdata[UNIT_IO*DW+:DW]),
        .reg_rdata     (unit_rdata[UNIT_IO*DW+:DW]),
        .reg_hit       (unit_hit[UNIT_IO]),
        .local_time    (local_time),
        .dom_time      (dom_time),
        .dom_step_epoch(dom_step_epoch),
        .event_in      (event_in),
        .periodic_out  (periodic_out),
        .gate_start    (gate_start),
        .gate_phase    (gate_phase),
        .div_req_valid (div_req_valid[`ATW_DIV_IO]),
        .div_req_ready (div_req_ready[`ATW_DIV_IO]),
        .div_req_num   (div_req_num[`ATW_DIV_IO*`ATW_DIV_N_W+:`ATW_DIV_N_W]),
        .div_req_den   (div_req_den[`ATW_DIV_IO*`ATW_DIV_D_W+:`ATW_DIV_D_W]),
        .div_req_tag   (div_req_tag[`ATW_DIV_IO*TAGW+:TAGW]),
        .div_rsp_valid (div_rsp_valid[`ATW_DIV_IO]),
        .div_rsp_quot  (div_rsp_quot),
        .div_rsp_rem   (div_rsp_rem),
        .div_rsp_ovf   (div_rsp_ovf),
        .div_rsp_tag   (div_rsp_tag),
        .irq_event     (irq_io)
    );

    generate
        for (p = 0; p < NP; p = p + 1) begin : g_port
            localparam [`ATW_PORT_W-1:0] INDEX = p;

            // Steer each port's classes and lines to the engines
            for (c = 0; c < NC; c = c + 1) begin : g_class
                assign class_valid[c*NP+p]      = desc_valid[p*NC+c];
                assign class_grant[c*NP+p]      = desc_grant[p*NC+c];
                assign class_word_valid[c*NP+p] = desc_word_valid[p*NC+c];
                assign desc_req[p*NC+c]         = class_req[c*NP+p];
            end

            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_PD_RESP] = pd_resp_valid[p];
            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_SYNC] = sy_sync_valid[p];
            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_FOLLOW_UP] = sy_fu_valid[p];
            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_PD_RFU] = pd_rfu_valid[p];
            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_PD_REQ] = pd_req_valid[p];
            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_ANNOUNCE] = bm_ann_valid[p];
            assign txq_valid[p*`ATW_NUM_TXQ+`ATW_TXQ_SIGNALING] = bm_sig_valid[p];

            // Hold every TX request until CLOCK_ID is set, so no message carries identity zero
            assign txq_valid_held[p*`ATW_NUM_TXQ+:`ATW_NUM_TXQ] =
                txq_valid[p*`ATW_NUM_TXQ+:`ATW_NUM_TXQ] & {`ATW_NUM_TXQ{cfg_clock_id_set}};
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_PD_RESP)*QW+:QW] = pd_resp_data[p*QW+:QW];
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_SYNC)*QW+:QW] = sy_sync_data[p*QW+:QW];
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_FOLLOW_UP)*QW+:QW] = sy_fu_data[p*QW+:QW];
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_PD_RFU)*QW+:QW] = pd_rfu_data[p*QW+:QW];
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_PD_REQ)*QW+:QW] = pd_req_data[p*QW+:QW];
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_ANNOUNCE)*QW+:QW] = bm_ann_data[p*QW+:QW];
            assign txq_data[(p*`ATW_NUM_TXQ+`ATW_TXQ_SIGNALING)*QW+:QW] = bm_sig_data[p*QW+:QW];
            assign pd_resp_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_PD_RESP];
            assign sy_sync_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_SYNC];
            assign sy_fu_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_FOLLOW_UP];
            assign pd_rfu_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_PD_RFU];
            assign pd_req_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_PD_REQ];
            assign bm_ann_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_ANNOUNCE];
            assign bm_sig_ready[p] = txq_ready[p*`ATW_NUM_TXQ+`ATW_TXQ_SIGNALING];

            // Hold the pathTrace slot that a posted Announce request will read
            /* verilator lint_off UNUSEDSIGNAL */
            wire [QW-1:0] ann_request = bm_ann_data[p*QW+:QW];
            /* verilator lint_on UNUSEDSIGNAL */
            assign tr_post_valid[p] = bm_ann_valid[p] && ann_request[`ATW_Q_TR_VALID] &&
                !ann_request[`ATW_Q_TR_OVERFLOW] && (ann_request[`ATW_Q_TR_LEN] != 7'd0);
            assign tr_post_port[p*PW+:PW] = ann_request[`ATW_Q_TR_PORT];
            assign tr_post_slot[p*TSW+:TSW] = ann_request[`ATW_Q_TR_SLOT];

            for (e = 0; e < `ATW_NUM_ENGINES; e = e + 1) begin : g_body
                assign body_valid[p*`ATW_NUM_ENGINES+e] =
                    eng_body_valid[e] && (eng_body_port[e*`ATW_PORT_W+:`ATW_PORT_W] == p);
            end

            assign pd_rec_valid[p] = rec_valid[p*`ATW_NUM_ENGINES+`ATW_ENG_PDELAY];
            assign sy_rec_valid[p] = rec_valid[p*`ATW_NUM_ENGINES+`ATW_ENG_SYNC];
            assign rec_ready[p*`ATW_NUM_ENGINES+`ATW_ENG_PDELAY] = pd_rec_ready[p];
            assign rec_ready[p*`ATW_NUM_ENGINES+`ATW_ENG_SYNC] = sy_rec_ready[p];
            // No BMCA message is two-step, a stray record is drained
            assign rec_ready[p*`ATW_NUM_ENGINES+`ATW_ENG_BMCA] = 1'b1;

            atw_port #(
                .NUM_PORTS  (NUM_PORTS),
                .NUM_DOMAINS(NUM_DOMAINS),
                .FIFO_DEPTH (FIFO_DEPTH)
            ) u_port (
                .clk                 (clk),
                .rst_n               (rst_n),
                .port_index          (INDEX),
                .port_rst            (port_rst[p]),
                .port_epoch          (port_epoch[p*EW+:EW]),
                .dom_epoch           (dom_epoch),
                .cfg_clock_id        (cfg_clock_id),
                .cfg_dom_enable      (cfg_dom_enable),
                .cfg_dom_number      (cfg_dom_number),
                .cfg_dom_major_sdo   (cfg_dom_major_sdo),
                .cfg_dom_minor_sdo   (cfg_dom_minor_sdo),
                .reg_valid           (unit_valid[UNIT_PORT0+p]),
                .reg_write           (unit_write[UNIT_PORT0+p]),
                .reg_addr            (unit_addr[(UNIT_PORT0+p)*AW+:AW]),
                .reg_wdata           (unit_wdata[(UNIT_PORT0+p)*DW+:DW]),
                .reg_rdata           (unit_rdata[(UNIT_PORT0+p)*DW+:DW]),
                .reg_hit             (unit_hit[UNIT_PORT0+p]),
                .port_speed          (port_speed[p]),
                .s_phy_rx_valid      (s_phy_rx_valid[p]),
                .s_phy_rx_data       (s_phy_rx_data[p*`ATW_BEAT_W+:`ATW_BEAT_W]),
                .s_phy_rx_sof        (s_phy_rx_sof[p]),
                .s_phy_rx_eof        (s_phy_rx_eof[p]),
                .s_phy_rx_odd        (s_phy_rx_odd[p]),
                .s_phy_rx_err        (s_phy_rx_err[p]),
                .s_phy_rx_phase      (s_phy_rx_phase[p*`ATW_PHASE_W+:`ATW_PHASE_W]),
                .m_mac_rx_valid      (m_mac_rx_valid[p]),
                .m_mac_rx_data       (m_mac_rx_data[p*`ATW_BEAT_W+:`ATW_BEAT_W]),
                .m_mac_rx_sof        (m_mac_rx_sof[p]),
                .m_mac_rx_eof        (m_mac_rx_eof[p]),
                .m_mac_rx_odd        (m_mac_rx_odd[p]),
                .m_mac_rx_err        (m_mac_rx_err[p]),
                .m_mac_rx_ts         (m_mac_rx_ts[p*`ATW_TS_W+:`ATW_TS_W]),
                .s_mac_tx_valid      (s_mac_tx_valid[p]),
                .s_mac_tx_data       (s_mac_tx_data[p*`ATW_BEAT_W+:`ATW_BEAT_W]),
                .s_mac_tx_sof        (s_mac_tx_sof[p]),
                .s_mac_tx_eof        (s_mac_tx_eof[p]),
                .s_mac_tx_odd        (s_mac_tx_odd[p]),
                .s_mac_tx_err        (s_mac_tx_err[p]),
                .s_mac_tx_ready      (s_mac_tx_ready[p]),
                .s_mac_tx_transit    (s_mac_tx_transit[p]),
                .s_mac_tx_ts         (s_mac_tx_ts[p*`ATW_TS_W+:`ATW_TS_W]),
                .s_mac_tx_in_port    (s_mac_tx_in_port[p*PW+:PW]),
                .s_mac_tx_sw_req     (s_mac_tx_sw_req[p]),
                .s_mac_tx_sw_tag     (s_mac_tx_sw_tag[p*16+:16]),
                .m_phy_tx_valid      (m_phy_tx_valid[p]),
                .m_phy_tx_data       (m_phy_tx_data[p*`ATW_BEAT_W+:`ATW_BEAT_W]),
                .m_phy_tx_sof        (m_phy_tx_sof[p]),
                .m_phy_tx_eof        (m_phy_tx_eof[p]),
                .m_phy_tx_odd        (m_phy_tx_odd[p]),
                .m_phy_tx_err        (m_phy_tx_err[p]),
                .m_phy_tx_ready      (m_phy_tx_ready[p]),
                .m_phy_tx_phase_valid(m_phy_tx_phase_valid[p]),
                .m_phy_tx_phase      (m_phy_tx_phase[p*`ATW_PHASE_W+:`ATW_PHASE_W]),
                .local_time          (local_time),
                .dom_time            (dom_time),
                .dom_step_epoch      (dom_step_epoch),
                .dom_stepped         (dom_stepped),
                .dom_rst_rise        (dom_rst_rise),
                .desc_valid          (desc_valid[p*NC+:NC]),
                .desc_req            (desc_req[p*NC+:NC]),
                .desc_grant          (desc_grant[p*NC+:NC]),
                .desc_word_valid     (desc_word_valid[p*NC+:NC]),
                .desc_word_data      (desc_word_data[p*WW+:WW]),
                .desc_word_last      (desc_word_last[p]),
                .desc_word_drop      (desc_word_drop[p]),
                .txq_valid           (txq_valid_held[p*`ATW_NUM_TXQ+:`ATW_NUM_TXQ]),
                .txq_data            (txq_data[p*`ATW_NUM_TXQ*QW+:`ATW_NUM_TXQ*QW]),
                .txq_ready           (txq_ready[p*`ATW_NUM_TXQ+:`ATW_NUM_TXQ]),
                .body_valid          (body_valid[p*`ATW_NUM_ENGINES+:`ATW_NUM_ENGINES]),
                .body_data           (eng_body_data),
                .body_ready          (body_ready[p*`ATW_NUM_ENGINES+:`ATW_NUM_ENGINES]),
                .rec_valid           (rec_valid[p*`ATW_NUM_ENGINES+:`ATW_NUM_ENGINES]),
                .rec_data            (rec_data[p*RW+:RW]),
                .rec_ready           (rec_ready[p*`ATW_NUM_ENGINES+:`ATW_NUM_ENGINES]),
                .tr_alloc_req        (tr_alloc_req[p]),
                .tr_alloc_grant      (tr_alloc_grant[p]),
                .tr_alloc_slot       (tr_alloc_slot[p*TSW+:TSW]),
                .tr_wr_valid         (tr_wr_valid[p]),
                .tr_wr_slot          (tr_wr_slot[p*TSW+:TSW]),
                .tr_wr_index         (tr_wr_index[p*6+:6]),
                .tr_wr_data          (tr_wr_data[p*64+:64]),
                .tr_done_valid       (tr_done_valid[p]),
                .tr_done_slot        (tr_done_slot[p*TSW+:TSW]),
                .tr_done_keep        (tr_done_keep[p]),
                .tr_rd_valid         (tr_rd_valid[p]),
                .tr_rd_ready         (tr_rd_ready[p]),
                .tr_rd_port          (tr_rd_port[p*PW+:PW]),
                .tr_rd_slot          (tr_rd_slot[p*TSW+:TSW]),
                .tr_rd_index         (tr_rd_index[p*6+:6]),
                .tr_rsp_valid        (tr_rsp_valid[p]),
                .tr_rsp_data         (tr_rsp_data[p*64+:64]),
                .tr_hold_valid       (tr_hold_valid[p]),
                .tr_hold_port        (tr_hold_port[p*PW+:PW]),
                .tr_hold_slot        (tr_hold_slot[p*TSW+:TSW]),
                .tr_hold_set         (tr_hold_set[p]),
                .link_delay          (pd_link_delay),
                .dom_rate_ratio      (dom_rate_ratio),
                .mul_req_valid       (mul_req_valid[`ATW_MUL_EDIT0+p]),
                .mul_req_ready       (mul_req_ready[`ATW_MUL_EDIT0+p]),
                .mul_req_a           (mul_req_a[(`ATW_MUL_EDIT0+p)*`ATW_MUL_A_W+:`ATW_MUL_A_W]),
                .mul_req_b           (mul_req_b[(`ATW_MUL_EDIT0+p)*`ATW_MUL_B_W+:`ATW_MUL_B_W]),
                .mul_req_tag         (mul_req_tag[(`ATW_MUL_EDIT0+p)*TAGW+:TAGW]),
                .mul_rsp_valid       (mul_rsp_valid[`ATW_MUL_EDIT0+p]),
                .mul_rsp_product     (mul_rsp_product),
                .mul_rsp_tag         (mul_rsp_tag),
                .irq_event           (irq_port[p*`ATW_IRQ_W+:`ATW_IRQ_W])
            );
        end

        // Return the ready of the port each engine writes to
        for (e = 0; e < `ATW_NUM_ENGINES; e = e + 1) begin : g_body_ready
            assign eng_body_ready[e] = body_ready[eng_body_port[e*`ATW_PORT_W+:`ATW_PORT_W]*`ATW_NUM_ENGINES+e];
        end
    endgenerate

endmodule
