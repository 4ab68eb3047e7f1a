// Netlist reset check

`timescale 1ns / 1ps
`include "atw_defs.vh"

module tb_gate_reset;

    // Size of the synthesized netlist
    localparam NP = 2;
    localparam ND = 1;
    localparam DEPTH = 8;
    localparam [`ATW_REG_DATA_W-1:0] PARAMS_VALUE = (DEPTH << 8) | (ND << 4) | NP;

    localparam PERIOD_NS = 12.5;
    localparam CHECK_CYCLES = 256;
    localparam APB_TIMEOUT = 64;

    reg clk;
    reg rst_n;

    reg                        psel;
    reg                        penable;
    reg                        pwrite;
    reg [`ATW_REG_ADDR_W-1:0]  paddr;
    reg [`ATW_REG_DATA_W-1:0]  pwdata;
    wire [`ATW_REG_DATA_W-1:0] prdata;
    wire                       pready;
    wire                       pslverr;
    wire                       irq;

    wire [NP-1:0]                 mac_rx_valid;
    wire [NP*`ATW_BEAT_W-1:0]     mac_rx_data;
    wire [NP-1:0]                 mac_rx_sof;
    wire [NP-1:0]                 mac_rx_eof;
    wire [NP-1:0]                 mac_rx_odd;
    wire [NP-1:0]                 mac_rx_err;
    wire [NP*`ATW_TS_W-1:0]       mac_rx_ts;
    wire [NP-1:0]                 mac_tx_ready;
    wire [NP-1:0]                 phy_tx_valid;
    wire [NP*`ATW_BEAT_W-1:0]     phy_tx_data;
    wire [NP-1:0]                 phy_tx_sof;
    wire [NP-1:0]                 phy_tx_eof;
    wire [NP-1:0]                 phy_tx_odd;
    wire [NP-1:0]                 phy_tx_err;
    wire [3:0]                    periodic_out;
    wire [NP-1:0]                 gate_start;
    wire [NP*`ATW_PHASE_W-1:0]    gate_phase;
    wire [ND*`ATW_SEC_W-1:0]      tod_sec;
    wire [ND*`ATW_NS_W-1:0]       tod_ns;
    wire [ND*`ATW_TS_FRAC_W-1:0]  tod_frac;
    wire [ND*`ATW_EPOCH_W-1:0]    tod_epoch;

    integer reset_cycles;
    integer cycle;
    integer unknown_bits;
    integer failures;
    reg [`ATW_REG_DATA_W-1:0] read_data;

    atw_ptp dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .s_apb_psel          (psel),
        .s_apb_penable       (penable),
        .s_apb_pwrite        (pwrite),
        .s_apb_paddr         (paddr),
        .s_apb_pwdata        (pwdata),
        .s_apb_pstrb         (4'hf),
        .s_apb_pprot         (3'b000),
        .s_apb_prdata        (prdata),
        .s_apb_pready        (pready),
        .s_apb_pslverr       (pslverr),
        .irq                 (irq),
        .port_link_up        ({NP{1'b1}}),
        .port_speed          ({NP{1'b1}}),
        .s_phy_rx_valid      ({NP{1'b0}}),
        .s_phy_rx_data       ({(NP * `ATW_BEAT_W) {1'b0}}),
        .s_phy_rx_sof        ({NP{1'b0}}),
        .s_phy_rx_eof        ({NP{1'b0}}),
        .s_phy_rx_odd        ({NP{1'b0}}),
        .s_phy_rx_err        ({NP{1'b0}}),
        .s_phy_rx_phase      ({(NP * `ATW_PHASE_W) {1'b0}}),
        .m_mac_rx_valid      (mac_rx_valid),
        .m_mac_rx_data       (mac_rx_data),
        .m_mac_rx_sof        (mac_rx_sof),
        .m_mac_rx_eof        (mac_rx_eof),
        .m_mac_rx_odd        (mac_rx_odd),
        .m_mac_rx_err        (mac_rx_err),
        .m_mac_rx_ts         (mac_rx_ts),
        .s_mac_tx_valid      ({NP{1'b0}}),
        .s_mac_tx_data       ({(NP * `ATW_BEAT_W) {1'b0}}),
        .s_mac_tx_sof        ({NP{1'b0}}),
        .s_mac_tx_eof        ({NP{1'b0}}),
        .s_mac_tx_odd        ({NP{1'b0}}),
        .s_mac_tx_err        ({NP{1'b0}}),
        .s_mac_tx_ready      (mac_tx_ready),
        .s_mac_tx_transit    ({NP{1'b0}}),
        .s_mac_tx_ts         ({(NP * `ATW_TS_W) {1'b0}}),
        .s_mac_tx_in_port    ({(NP * `ATW_PORT_W) {1'b0}}),
        .s_mac_tx_sw_req     ({NP{1'b0}}),
        .s_mac_tx_sw_tag     ({(NP * 16) {1'b0}}),
        .m_phy_tx_valid      (phy_tx_valid),
        .m_phy_tx_data       (phy_tx_data),
        .m_phy_tx_sof        (phy_tx_sof),
        .m_phy_tx_eof        (phy_tx_eof),
        .m_phy_tx_odd        (phy_tx_odd),
        .m_phy_tx_err        (phy_tx_err),
        .m_phy_tx_ready      ({NP{1'b1}}),
        .m_phy_tx_phase_valid({NP{1'b0}}),
        .m_phy_tx_phase      ({(NP * `ATW_PHASE_W) {1'b0}}),
        .pps_in              (1'b0),
        .event_in            (4'h0),
        .periodic_out        (periodic_out),
        .gate_start          (gate_start),
        .gate_phase          (gate_phase),
        .tod_sec             (tod_sec),
        .tod_ns              (tod_ns),
        .tod_frac            (tod_frac),
        .tod_epoch           (tod_epoch)
    );

    initial clk = 1'b0;
    always #(PERIOD_NS / 2.0) clk = ~clk;

    // Count the unknown bits of one output and name the first 20 of the run
    task check_known;
        input [8*24-1:0] name;
        input [63:0] value;
        input integer width;
        integer bit_index;
        begin
            for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
                if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
                    if (unknown_bits < 20) begin
                        $display("FAILED: %0s[%0d] is %b, %0d cycles after reset release", name, bit_index,
                                 value[bit_index], cycle);
                    end
                    unknown_bits = unknown_bits + 1;
                end
            end
        end
    endtask

    task check_controls;
        begin
            check_known("s_apb_pready", {63'd0, pready}, 1);
            check_known("s_apb_pslverr", {63'd0, pslverr}, 1);
            check_known("irq", {63'd0, irq}, 1);
            check_known("m_mac_rx_valid", {{(64 - NP) {1'b0}}, mac_rx_valid}, NP);
            check_known("m_mac_rx_sof", {{(64 - NP) {1'b0}}, mac_rx_sof}, NP);
            check_known("m_mac_rx_eof", {{(64 - NP) {1'b0}}, mac_rx_eof}, NP);
            check_known("s_mac_tx_ready", {{(64 - NP) {1'b0}}, mac_tx_ready}, NP);
            check_known("m_phy_tx_valid", {{(64 - NP) {1'b0}}, phy_tx_valid}, NP);
            check_known("m_phy_tx_sof", {{(64 - NP) {1'b0}}, phy_tx_sof}, NP);
            check_known("m_phy_tx_eof", {{(64 - NP) {1'b0}}, phy_tx_eof}, NP);
            check_known("periodic_out", {60'd0, periodic_out}, 4);
            check_known("gate_start", {{(64 - NP) {1'b0}}, gate_start}, NP);
        end
    endtask

    // Read one register, checking the handshake outputs on every cycle
    task apb_read;
        input [`ATW_REG_ADDR_W-1:0] address;
        output [`ATW_REG_DATA_W-1:0] data;
        integer wait_cycles;
        begin
            @(posedge clk);
            psel    <= 1'b1;
            penable <= 1'b0;
            pwrite  <= 1'b0;
            paddr   <= address;
            @(posedge clk);
            penable <= 1'b1;
            wait_cycles = 0;
            @(negedge clk);
            cycle = cycle + 1;
            check_controls;
            while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
                @(negedge clk);
                cycle = cycle + 1;
                check_controls;
                wait_cycles = wait_cycles + 1;
            end
            data = prdata;
            if (pready !== 1'b1) begin
                $display("FAILED: no PREADY within %0d cycles of a read of %h", APB_TIMEOUT, address);
                failures = failures + 1;
            end else if (pslverr !== 1'b0) begin
                $display("FAILED: PSLVERR on a read of %h", address);
                failures = failures + 1;
            end
            @(posedge clk);
            psel    <= 1'b0;
            penable <= 1'b0;
        end
    endtask

    initial begin
        // Take the reset length from +RESET_CYCLES, where 0 runs the check without a reset
        if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
        unknown_bits = 0;
        failures = 0;
        cycle = 0;
        psel = 1'b0;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = {`ATW_REG_ADDR_W{1'b0}};
        pwdata = {`ATW_REG_DATA_W{1'b0}};

        // Hold reset from unknown flip-flop and macro state
        rst_n = (reset_cycles == 0);
        $display("gate: reset held for %0d cycles", reset_cycles);
        repeat (reset_cycles) @(posedge clk);
        #1 rst_n = 1'b1;

        // Check the control outputs on every cycle after release
        $display("gate: checking control outputs for %0d cycles after release", CHECK_CYCLES);
        for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
            @(negedge clk);
            check_controls;
        end

        // Read the identity and size registers through the netlist
        $display("gate: reading ID and PARAMS");
        apb_read(`ATW_R_ID, read_data);
        if (read_data !== `ATW_ID_VALUE) begin
            $display("FAILED: ID reads %h, expected %h", read_data, `ATW_ID_VALUE);
            failures = failures + 1;
        end
        apb_read(`ATW_R_PARAMS, read_data);
        if (read_data !== PARAMS_VALUE) begin
            $display("FAILED: PARAMS reads %h, expected %h", read_data, PARAMS_VALUE);
            failures = failures + 1;
        end

        if (unknown_bits > 0) begin
            $display("FAILED: %0d unknown control output bits", unknown_bits);
            failures = failures + 1;
        end
        if (failures == 0) begin
            $display("gate: PASSED, every control output known for %0d cycles after reset", CHECK_CYCLES);
            $finish;
        end
        $display("gate: FAILED, %0d failures", failures);
        $fatal(1);
    end

endmodule
