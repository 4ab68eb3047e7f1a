// Atwater-PTP periodic start generator

`include "atw_defs.vh"

module atw_io_gen #(
    parameter PULSE = 0
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    enable,
    input wire                    disarm,
    input wire [ `ATW_TIME_W-1:0] time_now,
    input wire [`ATW_EPOCH_W-1:0] epoch_now,
    input wire [   `ATW_NS_W-1:0] width_ns,

    // Start time from the alignment engine
    input wire                    arm_valid,
    input wire [  `ATW_SEC_W-1:0] arm_sec,
    input wire [   `ATW_NS_W-1:0] arm_ns,
    input wire [             4:0] arm_period_sec,
    input wire [   `ATW_NS_W-1:0] arm_period_ns,
    input wire [`ATW_EPOCH_W-1:0] arm_epoch,

    output wire                    armed,
    output wire                    start,
    output wire [`ATW_PHASE_W-1:0] phase,
    output wire                    level
);

    localparam SECW = `ATW_SEC_W;
    localparam NSW = `ATW_NS_W;
    localparam EW = `ATW_EPOCH_W;

    localparam [NSW-1:0] ONE_SECOND_NS = 30'd1000000000;

    // Window edges in 2^-32 ns, two and three nominal cycles ahead. A start up
    // to 1 ns below the window still counts, because a domain running faster
    // than nominal leaves small gaps between the windows of successive cycles.
    localparam [63:0] LEAD_LOW = 64'd107374182400;
    localparam [63:0] LEAD_HIGH = 64'd161061273600;
    localparam [63:0] LEAD_SLACK = 64'd103079215104;
    localparam [63:0] SECOND_FINE = 64'd4294967296000000000;

    reg            armed_reg;
    reg [SECW-1:0] start_sec_reg;
    reg [ NSW-1:0] start_ns_reg;
    reg [     4:0] period_sec_reg;
    reg [ NSW-1:0] period_ns_reg;
    reg [  EW-1:0] epoch_reg;
    reg            start_reg;
    reg [     3:0] phase_reg;
    reg            level_reg;
    reg            fall_armed_reg;
    reg [SECW-1:0] fall_sec_reg;
    reg [ NSW-1:0] fall_ns_reg;

    // First stage of the start and fall comparisons
    reg            rise_valid_reg;
    reg [     1:0] rise_sec_reg;
    reg [    62:0] rise_sub_reg;
    reg            fall_valid_reg;
    reg [     1:0] fall_sec_class_reg;
    reg [    62:0] fall_sub_reg;

    // Classify a seconds difference: 0 same, 1 one ahead, 2 behind, 3 far ahead
    function [1:0] sec_class;
        input [SECW:0] diff;
        begin
            if (diff == {(SECW + 1) {1'b0}}) begin
                sec_class = 2'd0;
            end else if (diff == {{SECW{1'b0}}, 1'b1}) begin
                sec_class = 2'd1;
            end else if (diff[SECW]) begin
                sec_class = 2'd2;
            end else begin
                sec_class = 2'd3;
            end
        end
    endfunction

    wire [SECW-1:0] now_sec = time_now[`ATW_TIME_SEC];
    wire [NSW-1:0] now_ns = time_now[`ATW_TIME_NS];
    wire [31:0] now_frac = time_now[`ATW_TIME_FRAC];

    // Finish the start comparison
    wire [63:0] rise_gap = {rise_sub_reg[62], rise_sub_reg} +
                           ((rise_sec_reg == 2'd1) ? SECOND_FINE : 64'd0);
    wire rise_near = (rise_sec_reg == 2'd0) || (rise_sec_reg == 2'd1);
    wire rise_late = rise_valid_reg && ((rise_sec_reg == 2'd2) || (rise_near && $signed(
        rise_gap
    ) < $signed(
        LEAD_SLACK
    )));
    wire rise_hit = rise_valid_reg && rise_near && !rise_late && ($signed(
        rise_gap
    ) < $signed(
        LEAD_HIGH
    ));
    wire rise_early = $signed(rise_gap) < $signed(LEAD_LOW);
    // A phase step is 25 x 2^27 in 2^-32 ns, so divide bits 35:27 by 25. A hit
    // lies within one cycle, so no higher bit is set.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [63:0] rise_into = rise_gap - LEAD_LOW;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [8:0] rise_units = rise_into[35:27];
    reg [3:0] rise_phase;
    integer k;
    always @(*) begin
        rise_phase = 4'd0;
        for (k = 1; k < 16; k = k + 1) begin
            if (!rise_early && ({23'd0, rise_units} >= 25 * k)) begin
                rise_phase = rise_phase + 4'd1;
            end
        end
    end

    // Finish the fall comparison
    wire [63:0] fall_gap = {fall_sub_reg[62], fall_sub_reg} +
                           ((fall_sec_class_reg == 2'd1) ? SECOND_FINE : 64'd0);
    wire        fall_hit = fall_valid_reg &&
                           ((fall_sec_class_reg == 2'd2) ||
                            (((fall_sec_class_reg == 2'd0) || (fall_sec_class_reg == 2'd1)) &&
                             ($signed(
        fall_gap
    ) < $signed(
        LEAD_HIGH
    ))));

    // Next start and the end of its pulse
    wire [NSW:0] next_ns_sum = {1'b0, start_ns_reg} + {1'b0, period_ns_reg};
    wire next_carry = (next_ns_sum >= {1'b0, ONE_SECOND_NS});
    wire [NSW-1:0]  next_ns     = next_carry ? (next_ns_sum[NSW-1:0] - ONE_SECOND_NS) : next_ns_sum[NSW-1:0];
    wire [SECW-1:0] next_sec    = start_sec_reg + {{(SECW-5){1'b0}}, period_sec_reg} +
                                  {{(SECW-1){1'b0}}, next_carry};
    wire [NSW:0] end_ns_sum = {1'b0, start_ns_reg} + {1'b0, width_ns};
    wire end_carry = (end_ns_sum >= {1'b0, ONE_SECOND_NS});
    wire [NSW-1:0] end_ns = end_carry ? (end_ns_sum[NSW-1:0] - ONE_SECOND_NS) : end_ns_sum[NSW-1:0];
    wire [SECW-1:0] end_sec = start_sec_reg + {{(SECW - 1) {1'b0}}, end_carry};

    wire [1:0] rise_class_now = sec_class({1'b0, start_sec_reg} - {1'b0, now_sec});
    wire [1:0] fall_class_now = sec_class({1'b0, fall_sec_reg} - {1'b0, now_sec});

    wire step_seen = armed_reg && (epoch_now != epoch_reg);
    wire stop = !enable || disarm || step_seen;
    wire advance = armed_reg && !stop && rise_hit;
    wire arm_take = arm_valid && enable && !disarm;

    always @(posedge clk) begin
        if (!rst_n) begin
            armed_reg      <= 1'b0;
            start_reg      <= 1'b0;
            phase_reg      <= 4'd0;
            level_reg      <= 1'b0;
            fall_armed_reg <= 1'b0;
            rise_valid_reg <= 1'b0;
            fall_valid_reg <= 1'b0;
        end else begin
            start_reg <= advance;
            if (advance) begin
                phase_reg <= rise_phase;
            end

            // Arm, run and stop
            if (arm_take) begin
                armed_reg <= 1'b1;
            end else if (stop || (armed_reg && rise_late)) begin
                armed_reg <= 1'b0;
            end

            // Drive the pulse output
            if ((PULSE != 0) && advance) begin
                level_reg      <= 1'b1;
                fall_armed_reg <= 1'b1;
            end else if (!enable || step_seen || fall_hit) begin
                level_reg      <= 1'b0;
                fall_armed_reg <= 1'b0;
            end

            // Compare only against a start that did not change this cycle
            rise_valid_reg <= armed_reg && !stop && !advance && !arm_take;
            fall_valid_reg <= (PULSE != 0) && fall_armed_reg && !advance && !fall_hit;
        end
    end

    // Start time and comparison datapath
    always @(posedge clk) begin
        if (arm_take) begin
            start_sec_reg  <= arm_sec;
            start_ns_reg   <= arm_ns;
            period_sec_reg <= arm_period_sec;
            period_ns_reg  <= arm_period_ns;
            epoch_reg      <= arm_epoch;
        end else if (advance) begin
            start_sec_reg <= next_sec;
            start_ns_reg  <= next_ns;
        end
        if (advance) begin
            fall_sec_reg <= end_sec;
            fall_ns_reg  <= end_ns;
        end
        rise_sec_reg       <= rise_class_now;
        rise_sub_reg       <= {1'b0, start_ns_reg, 32'd0} - {1'b0, now_ns, now_frac};
        fall_sec_class_reg <= fall_class_now;
        fall_sub_reg       <= {1'b0, fall_ns_reg, 32'd0} - {1'b0, now_ns, now_frac};
    end

    assign armed = armed_reg;
    assign start = start_reg;
    assign phase = phase_reg;
    assign level = level_reg;

endmodule
