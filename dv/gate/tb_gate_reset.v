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
    localparam MAC_DELAY = 6;
    localparam REPORT_LINES = 20;

    // Traffic plan, in cycles after release and bytes
    localparam RX_TAIL_CYCLES = 20;
    localparam RX_TAIL_STEP = 23;
    localparam RX_GAP = 12;
    localparam RX_FRAME_BYTES = 64;
    localparam TX_TAIL_CYCLES = 30;
    localparam [15:0] HEADLESS_DROP = 16'h0048;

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

    reg [NP-1:0]                  phy_rx_valid;
    reg [NP*`ATW_BEAT_W-1:0]      phy_rx_data;
    reg [NP-1:0]                  phy_rx_sof;
    reg [NP-1:0]                  phy_rx_eof;
    reg [NP-1:0]                  phy_rx_odd;
    reg [NP-1:0]                  phy_rx_err;
    reg [NP*`ATW_PHASE_W-1:0]     phy_rx_phase;
    reg [NP-1:0]                  mac_tx_valid;
    reg [NP*`ATW_BEAT_W-1:0]      mac_tx_data;
    reg [NP-1:0]                  mac_tx_eof;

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
    integer output_unknown [0:11];
    integer output_first [0:11];
    integer output_last [0:11];
    reg [8*24-1:0] output_name [0:11];
    integer stream_faults;
    integer failures;
    integer check_port;
    reg     checking;
    reg [`ATW_REG_DATA_W-1:0] read_data;

    // Per-port stream records
    integer tx_beat [0:NP-1];
    integer tx_taken [0:NP-1];
    integer tx_taken_in_reset [0:NP-1];
    integer tx_eof_cycle [0:NP-1];
    integer rx_matched [0:NP-1];
    integer rx_stray [0:NP-1];
    integer rx_stray_beats [0:NP-1];
    integer rx_stray_first [0:NP-1];
    integer rx_stray_last [0:NP-1];
    integer phy_tx_beats [0:NP-1];
    integer phy_tx_first [0:NP-1];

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
        .s_phy_rx_valid      (phy_rx_valid),
        .s_phy_rx_data       (phy_rx_data),
        .s_phy_rx_sof        (phy_rx_sof),
        .s_phy_rx_eof        (phy_rx_eof),
        .s_phy_rx_odd        (phy_rx_odd),
        .s_phy_rx_err        (phy_rx_err),
        .s_phy_rx_phase      (phy_rx_phase),
        .m_mac_rx_valid      (mac_rx_valid),
        .m_mac_rx_data       (mac_rx_data),
        .m_mac_rx_sof        (mac_rx_sof),
        .m_mac_rx_eof        (mac_rx_eof),
        .m_mac_rx_odd        (mac_rx_odd),
        .m_mac_rx_err        (mac_rx_err),
        .m_mac_rx_ts         (mac_rx_ts),
        .s_mac_tx_valid      (mac_tx_valid),
        .s_mac_tx_data       (mac_tx_data),
        .s_mac_tx_sof        ({NP{1'b0}}),
        .s_mac_tx_eof        (mac_tx_eof),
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

    // PHY RX plan of port p
    function integer tail_eof_cycle;
        input integer port;
        begin
            tail_eof_cycle = reset_cycles + RX_TAIL_CYCLES + RX_TAIL_STEP * port;
        end
    endfunction

    function integer frame_sof_cycle;
        input integer port;
        begin
            frame_sof_cycle = tail_eof_cycle(port) + 1 + RX_GAP;
        end
    endfunction

    function integer frame_bytes;
        input integer port;
        begin
            frame_bytes = RX_FRAME_BYTES - port;
        end
    endfunction

    function [7:0] frame_byte;
        input integer port;
        input integer index;
        begin
            frame_byte = 8'h5a + 8'h40 * port + 8'd7 * index;
        end
    endfunction

    // PHY RX beat of port p in a cycle, as {valid, sof, eof, odd, err, phase, data}
    function [4+`ATW_PHASE_W+`ATW_BEAT_W:0] rx_beat;
        input integer port;
        input integer when;
        integer first;
        reg last;
        reg odd;
        begin
            rx_beat = 0;
            if (when <= tail_eof_cycle(port)) begin
                rx_beat = {1'b1, 1'b0, when == tail_eof_cycle(port), 2'b00, {`ATW_PHASE_W{1'b0}},
                           8'hb0 + port[7:0], when[7:0]};
            end else if (when >= frame_sof_cycle(port)) begin
                first = 2 * (when - frame_sof_cycle(port));
                if (first < frame_bytes(port)) begin
                    last = first + 2 >= frame_bytes(port);
                    odd = last && first + 1 == frame_bytes(port);
                    rx_beat = {1'b1, first == 0, last, odd, 1'b0,
                               (first == 0) ? port[`ATW_PHASE_W-1:0] + 4'd5 : {`ATW_PHASE_W{1'b0}},
                               frame_byte(port, first), odd ? 8'h00 : frame_byte(port, first + 1)};
                end
            end
        end
    endfunction

    // Count the unknown bits of one output and name the first 20 of the run
    task check_known;
        input integer index;
        input [8*24-1:0] name;
        input [63:0] value;
        input integer width;
        integer bit_index;
        begin
            output_name[index] = name;
            for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
                if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
                    if (unknown_bits < REPORT_LINES) begin
                        $display("FAILED: %0s[%0d] is %b, %0d cycles after reset release", name, bit_index,
                                 value[bit_index], cycle - reset_cycles);
                    end
                    unknown_bits = unknown_bits + 1;
                    if (output_unknown[index] == 0) output_first[index] = cycle - reset_cycles;
                    output_last[index] = cycle - reset_cycles;
                    output_unknown[index] = output_unknown[index] + 1;
                end
            end
        end
    endtask

    task check_controls;
        begin
            check_known(0, "s_apb_pready", {63'd0, pready}, 1);
            check_known(1, "s_apb_pslverr", {63'd0, pslverr}, 1);
            check_known(2, "irq", {63'd0, irq}, 1);
            check_known(3, "m_mac_rx_valid", {{(64 - NP) {1'b0}}, mac_rx_valid}, NP);
            check_known(4, "m_mac_rx_sof", {{(64 - NP) {1'b0}}, mac_rx_sof}, NP);
            check_known(5, "m_mac_rx_eof", {{(64 - NP) {1'b0}}, mac_rx_eof}, NP);
            check_known(6, "s_mac_tx_ready", {{(64 - NP) {1'b0}}, mac_tx_ready}, NP);
            check_known(7, "m_phy_tx_valid", {{(64 - NP) {1'b0}}, phy_tx_valid}, NP);
            check_known(8, "m_phy_tx_sof", {{(64 - NP) {1'b0}}, phy_tx_sof}, NP);
            check_known(9, "m_phy_tx_eof", {{(64 - NP) {1'b0}}, phy_tx_eof}, NP);
            check_known(10, "periodic_out", {60'd0, periodic_out}, 4);
            check_known(11, "gate_start", {{(64 - NP) {1'b0}}, gate_start}, NP);
        end
    endtask

    // Compare MAC RX with PHY RX of 6 cycles earlier, from the frame after the open one
    task check_mac_rx;
        input integer port;
        reg [4+`ATW_PHASE_W+`ATW_BEAT_W:0] expected;
        reg [`ATW_TS_W-1:0] stamp;
        reg [`ATW_BEAT_W-1:0] data;
        reg valid, sof, eof, odd, err;
        begin
            expected = 0;
            if (cycle - MAC_DELAY >= frame_sof_cycle(port)) expected = rx_beat(port, cycle - MAC_DELAY);
            valid = mac_rx_valid[port];
            sof = mac_rx_sof[port];
            eof = mac_rx_eof[port];
            odd = mac_rx_odd[port];
            err = mac_rx_err[port];
            data = mac_rx_data[port*`ATW_BEAT_W+:`ATW_BEAT_W];
            stamp = mac_rx_ts[port*`ATW_TS_W+:`ATW_TS_W];
            if (!expected[4+`ATW_PHASE_W+`ATW_BEAT_W]) begin
                if (valid !== 1'b0) begin
                    if (rx_stray[port] == 0) rx_stray_first[port] = cycle;
                    rx_stray_last[port] = cycle;
                    rx_stray[port] = rx_stray[port] + 1;
                end
                if (valid === 1'b1) begin
                    rx_stray_beats[port] = rx_stray_beats[port] + 1;
                    if (stream_faults < REPORT_LINES) begin
                        $display("FAILED: port %0d MAC RX beat s%b e%b o%b r%b data %h in cycle %0d (%0d after release), expected none",
                                 port, sof, eof, odd, err, data, cycle, cycle - reset_cycles);
                    end
                    stream_faults = stream_faults + 1;
                end
            end else if (valid !== 1'b1 || sof !== expected[3+`ATW_PHASE_W+`ATW_BEAT_W] ||
                         eof !== expected[2+`ATW_PHASE_W+`ATW_BEAT_W] || data !== expected[`ATW_BEAT_W-1:0] ||
                         (expected[2+`ATW_PHASE_W+`ATW_BEAT_W] &&
                          (odd !== expected[1+`ATW_PHASE_W+`ATW_BEAT_W] ||
                           err !== expected[`ATW_PHASE_W+`ATW_BEAT_W])) ||
                         (sof === 1'b1 && ^stamp === 1'bx)) begin
                if (stream_faults < REPORT_LINES) begin
                    $display("FAILED: port %0d MAC RX v%b s%b e%b o%b r%b data %h%0s in cycle %0d, expected PHY RX of cycle %0d: s%b e%b o%b r%b data %h",
                             port, valid, sof, eof, odd, err, data,
                             (sof === 1'b1 && ^stamp === 1'bx) ? " with an unknown timestamp" : "", cycle,
                             cycle - MAC_DELAY, expected[3+`ATW_PHASE_W+`ATW_BEAT_W],
                             expected[2+`ATW_PHASE_W+`ATW_BEAT_W], expected[1+`ATW_PHASE_W+`ATW_BEAT_W],
                             expected[`ATW_PHASE_W+`ATW_BEAT_W], expected[`ATW_BEAT_W-1:0]);
                end
                stream_faults = stream_faults + 1;
            end else begin
                rx_matched[port] = rx_matched[port] + 1;
            end
        end
    endtask

    task check_phy_tx;
        input integer port;
        begin
            if (phy_tx_valid[port] !== 1'b0) begin
                if (phy_tx_beats[port] == 0) phy_tx_first[port] = cycle;
                phy_tx_beats[port] = phy_tx_beats[port] + 1;
            end
            if (phy_tx_valid[port] === 1'b1) begin
                if (stream_faults < REPORT_LINES) begin
                    $display("FAILED: port %0d PHY TX beat s%b e%b r%b data %h in cycle %0d (%0d after release), nothing was sent",
                             port, phy_tx_sof[port], phy_tx_eof[port], phy_tx_err[port],
                             phy_tx_data[port*`ATW_BEAT_W+:`ATW_BEAT_W], cycle, cycle - reset_cycles);
                end
                stream_faults = stream_faults + 1;
            end
        end
    endtask

    // Drive the inputs of this cycle
    task drive_inputs;
        integer port;
        reg [4+`ATW_PHASE_W+`ATW_BEAT_W:0] beat;
        begin
            rst_n = cycle >= reset_cycles;
            for (port = 0; port < NP; port = port + 1) begin
                beat = rx_beat(port, cycle);
                {phy_rx_valid[port], phy_rx_sof[port], phy_rx_eof[port], phy_rx_odd[port], phy_rx_err[port]} =
                    beat[4+`ATW_PHASE_W+`ATW_BEAT_W-:5];
                phy_rx_phase[port*`ATW_PHASE_W+:`ATW_PHASE_W] = beat[`ATW_PHASE_W+`ATW_BEAT_W-1:`ATW_BEAT_W];
                phy_rx_data[port*`ATW_BEAT_W+:`ATW_BEAT_W] = beat[`ATW_BEAT_W-1:0];

                // Offer the MAC TX tail, which ends with the first beat offered after its length
                mac_tx_valid[port] = tx_eof_cycle[port] < 0;
                mac_tx_data[port*`ATW_BEAT_W+:`ATW_BEAT_W] = {8'hc0 + port[7:0], tx_beat[port][7:0]};
            end
        end
    endtask

    // Note the MAC TX beats taken in this cycle and choose the next ones
    task take_mac_tx;
        integer port;
        begin
            for (port = 0; port < NP; port = port + 1) begin
                if (mac_tx_valid[port] && mac_tx_ready[port] === 1'b1) begin
                    if (cycle >= reset_cycles) tx_taken[port] = tx_taken[port] + 1;
                    else tx_taken_in_reset[port] = tx_taken_in_reset[port] + 1;
                    if (mac_tx_eof[port]) begin
                        tx_eof_cycle[port] = cycle;
                        mac_tx_eof[port] = 1'b0;
                    end else begin
                        tx_beat[port] = tx_beat[port] + 1;
                        mac_tx_eof[port] = cycle + 1 >= reset_cycles + TX_TAIL_CYCLES;
                    end
                end
            end
        end
    endtask

    // Check the outputs of a cycle and drive its inputs at its falling edge.
    // Both belong to the same cycle, so MAC RX in cycle c + 6 repeats PHY RX of cycle c.
    always @(negedge clk) begin
        cycle = cycle + 1;
        if (checking && cycle >= reset_cycles) begin
            check_controls;
            for (check_port = 0; check_port < NP; check_port = check_port + 1) begin
                check_mac_rx(check_port);
                check_phy_tx(check_port);
            end
        end
        drive_inputs;
        take_mac_tx;
    end

    // Read one register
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
            while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
                @(negedge clk);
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

    integer port;

    initial begin
        // Take the reset length from +RESET_CYCLES, where 0 runs the check without a reset
        if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 8;
        unknown_bits = 0;
        stream_faults = 0;
        failures = 0;
        checking = 1'b1;
        psel = 1'b0;
        penable = 1'b0;
        pwrite = 1'b0;
        paddr = {`ATW_REG_ADDR_W{1'b0}};
        pwdata = {`ATW_REG_DATA_W{1'b0}};
        for (port = 0; port < NP; port = port + 1) begin
            tx_beat[port] = 0;
            tx_taken[port] = 0;
            tx_taken_in_reset[port] = 0;
            tx_eof_cycle[port] = -1;
            rx_matched[port] = 0;
            rx_stray[port] = 0;
            rx_stray_beats[port] = 0;
            rx_stray_first[port] = -1;
            rx_stray_last[port] = -1;
            phy_tx_beats[port] = 0;
            phy_tx_first[port] = -1;
        end
        mac_tx_eof = {NP{1'b0}};
        for (port = 0; port < 12; port = port + 1) output_unknown[port] = 0;

        // Start the streams inside their frames, from unknown flip-flop and macro state
        cycle = 0;
        drive_inputs;
        $display("gate: reset held for %0d cycles with PHY RX and MAC TX inside a frame from cycle 0", reset_cycles);
        for (port = 0; port < NP; port = port + 1) begin
            $display("gate: port %0d PHY RX tail ends in cycle %0d, next frame of %0d bytes from cycle %0d, MAC TX tail ends with the first beat offered from cycle %0d",
                     port, tail_eof_cycle(port), frame_bytes(port), frame_sof_cycle(port),
                     reset_cycles + TX_TAIL_CYCLES);
        end

        // Check every cycle after release while the streams run
        $display("gate: checking outputs for %0d cycles after release", CHECK_CYCLES);
        wait (cycle >= reset_cycles + CHECK_CYCLES);

        // Read the identity, size and headless drop count through the netlist
        $display("gate: reading ID, PARAMS and HEADLESS_DROP");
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
        for (port = 0; port < NP; port = port + 1) begin
            apb_read(`ATW_WIN_PORT0 + port * `ATW_WIN_PORT_STRIDE + `ATW_PWIN_TX + HEADLESS_DROP, read_data);
            $display("gate: port %0d MAC TX tail %0d beats taken after release (%0d in reset), eof taken in cycle %0d, HEADLESS_DROP %0d",
                     port, tx_taken[port], tx_taken_in_reset[port], tx_eof_cycle[port], read_data);
            if (tx_eof_cycle[port] < 0) begin
                $display("FAILED: port %0d MAC TX tail not taken up to its eof", port);
                failures = failures + 1;
            end
            if (read_data !== tx_taken[port]) begin
                $display("FAILED: port %0d HEADLESS_DROP reads %0d, expected the %0d tail beats taken after release",
                         port, read_data, tx_taken[port]);
                failures = failures + 1;
            end
        end
        checking = 1'b0;

        // Sum up the streams
        for (port = 0; port < NP; port = port + 1) begin
            $display("gate: port %0d MAC RX repeated %0d of %0d beats of the next frame, valid 1 or unknown in %0d other cycles (%0d beats, cycles %0d to %0d), PHY TX valid 1 or unknown in %0d cycles (first %0d)",
                     port, rx_matched[port], (frame_bytes(port) + 1) / 2, rx_stray[port], rx_stray_beats[port],
                     rx_stray_first[port], rx_stray_last[port], phy_tx_beats[port], phy_tx_first[port]);
            if (rx_matched[port] != (frame_bytes(port) + 1) / 2) begin
                $display("FAILED: port %0d MAC RX repeated %0d of the %0d beats of the frame after the open one",
                         port, rx_matched[port], (frame_bytes(port) + 1) / 2);
                failures = failures + 1;
            end
        end
        for (port = 0; port < 12; port = port + 1) begin
            if (output_unknown[port] > 0) begin
                $display("gate: %0s unknown in %0d bits, from %0d to %0d cycles after reset release", output_name[port],
                         output_unknown[port], output_first[port], output_last[port]);
            end
        end
        if (unknown_bits > 0) begin
            $display("FAILED: %0d unknown control output bits", unknown_bits);
            failures = failures + 1;
        end
        if (stream_faults > 0) begin
            $display("FAILED: %0d MAC RX or PHY TX beats against the reset rules", stream_faults);
            failures = failures + 1;
        end
        if (failures == 0) begin
            $display("gate: PASSED, control outputs known and streams as specified for %0d cycles after reset",
                     CHECK_CYCLES);
            $finish;
        end
        $display("gate: FAILED, %0d failures", failures);
        $fatal(1);
    end

endmodule
