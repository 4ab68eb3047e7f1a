// Atwater-PTP timing generator edges

`include "atw_defs.vh"

module atw_io_gen #(
    parameter PULSE = 0
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    enable,
    input wire                    disarm,
    input wire [`ATW_EPOCH_W-1:0] epoch_now,

    // Domain time two cycles back plus 25 ns, in 2^-5 ns modulo 512 ns,
    // and the shared check that finds the head edge less than 270 ns ahead
    input wire [13:0] phase_base,
    input wire        near_valid,

    // First start (and its fall) from the alignment engine
    input wire                            arm_valid,
    input wire [`ATW_SEC_W+`ATW_NS_W-1:0] arm_start,
    input wire [`ATW_SEC_W+`ATW_NS_W-1:0] arm_fall,
    input wire [        `ATW_EPOCH_W-1:0] arm_epoch,

    // Next edge from the shared datapath, close when it follows the edge
    // before it by less than 243 ns
    input wire                            edge_valid,
    input wire [`ATW_SEC_W+`ATW_NS_W-1:0] edge_time,
    input wire                            edge_close,

    output wire                            armed,
    output wire                            stop,
    output wire                            need,
    output wire [`ATW_SEC_W+`ATW_NS_W-1:0] head_time,
    output wire                            head_rise,
    output wire                            start,
    output wire [        `ATW_PHASE_W-1:0] phase,
    output wire                            level
);

    localparam EDGE_W = `ATW_SEC_W + `ATW_NS_W;
    localparam EW = `ATW_EPOCH_W;

    // Phase units are 2^-5 ns, a sixteenth of the cycle is 25 of them. The
    // start window is 0 to 400 units past T + 25 ns, with 32 units of slack.
    localparam [8:0] PHASE_STEP = 9'd25;
    localparam signed [13:0] UNITS_DUE = 14'sd400;
    localparam signed [13:0] UNITS_LATE = -14'sd32;

    reg                  armed_reg;
    reg     [    EW-1:0] epoch_reg;
    reg                  head_valid_reg;
    reg                  head_rise_reg;
    reg     [EDGE_W-1:0] head_reg;
    reg                  tail_valid_reg;
    reg     [EDGE_W-1:0] tail_reg;
    reg                  near_reg;
    reg                  tail_close_reg;
    reg     [       1:0] head_new_reg;
    reg                  start_reg;
    reg     [       3:0] phase_reg;
    reg                  level_reg;

    // Compare the low bits of the head edge with the domain time. They are
    // exact while the edge is less than 256 ns from T + 25 ns, because 10^9
    // is a multiple of 512, and the near flag says it is.
    wire    [      13:0] ahead = {head_reg[8:0], 5'd0} - phase_base;
    wire                 head_due = near_reg && ($signed(ahead) < UNITS_DUE);
    wire                 head_late = near_reg && ($signed(ahead) < UNITS_LATE);

    wire                 step_seen = armed_reg && (epoch_now != epoch_reg);
    wire                 halt = !enable || disarm || step_seen;
    wire                 live = armed_reg && head_valid_reg && !halt;
    wire                 rise_hit = live && head_rise_reg && head_due && !head_late;
    wire                 rise_late = live && head_rise_reg && head_late;
    wire                 fall_hit = live && !head_rise_reg && head_due;
    wire                 head_free = !head_valid_reg || rise_hit || fall_hit;
    wire                 arm_take = arm_valid && enable && !disarm;
    wire                 edge_take = edge_valid && armed_reg;

    // Place the start in sixteenths of the cycle, 0 in the slack below it
    wire    [       8:0] phase_units = ahead[8:0];
    wire                 phase_early = ahead[13];
    reg     [       3:0] rise_phase;
    integer              k;
    always @(*) begin
        rise_phase = 4'd0;
        for (k = 1; k < 16; k = k + 1) begin
            if (!phase_early && (phase_units >= PHASE_STEP * k[8:0])) begin
                rise_phase = rise_phase + 4'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            armed_reg      <= 1'b0;
            epoch_reg      <= {EW{1'b0}};
            head_valid_reg <= 1'b0;
            head_rise_reg  <= 1'b1;
            tail_valid_reg <= 1'b0;
            near_reg       <= 1'b0;
            head_new_reg   <= 2'b00;
            start_reg      <= 1'b0;
            phase_reg      <= 4'd0;
            level_reg      <= 1'b0;
        end else begin
            start_reg <= rise_hit;
            if (rise_hit) begin
                phase_reg <= rise_phase;
            end

            // Drive the pulse output, a stop ends a pulse in progress
            if ((PULSE != 0) && rise_hit) begin
                level_reg <= 1'b1;
            end else if (fall_hit || halt) begin
                level_reg <= 1'b0;
            end

            // Arm, move the edges on and stop. A head from the tail is near
            // when it follows the last edge closely; a head from the datapath
            // or the engine is at least 550 ns ahead and waits for the check.
            head_new_reg <= {
                head_new_reg[0], arm_take || (head_free && (tail_valid_reg || edge_take))
            };
            if (arm_take) begin
                armed_reg      <= 1'b1;
                epoch_reg      <= arm_epoch;
                head_valid_reg <= 1'b1;
                head_rise_reg  <= 1'b1;
                tail_valid_reg <= (PULSE != 0);
                tail_close_reg <= edge_close;
                near_reg       <= 1'b0;
            end else if (halt || rise_late) begin
                armed_reg      <= 1'b0;
                head_valid_reg <= 1'b0;
                tail_valid_reg <= 1'b0;
                near_reg       <= 1'b0;
            end else if (head_free) begin
                if (tail_valid_reg) begin
                    head_valid_reg <= 1'b1;
                    head_rise_reg  <= !head_rise_reg;
                    tail_valid_reg <= 1'b0;
                    near_reg       <= tail_close_reg;
                end else if (edge_take) begin
                    head_valid_reg <= 1'b1;
                    head_rise_reg  <= (PULSE != 0) ? !head_rise_reg : 1'b1;
                    near_reg       <= 1'b0;
                end else begin
                    head_valid_reg <= 1'b0;
                    near_reg       <= 1'b0;
                end
            end else begin
                if ((PULSE != 0) && edge_take) begin
                    tail_valid_reg <= 1'b1;
                    tail_close_reg <= edge_close;
                end

                // Take the check only if it saw the present head
                if (near_valid && (head_new_reg == 2'b00)) begin
                    near_reg <= 1'b1;
                end
            end
        end
    end

    // Edge times
    always @(posedge clk) begin
        if (arm_take) begin
            head_reg <= arm_start;
            tail_reg <= arm_fall;
        end else if (head_free && tail_valid_reg) begin
            head_reg <= tail_reg;
        end else if (head_free && edge_take) begin
            head_reg <= edge_time;
        end else if ((PULSE != 0) && edge_take) begin
            tail_reg <= edge_time;
        end
    end

    // A pulse output computes ahead into its tail, a gate into its head
    assign need      = armed_reg && !halt && ((PULSE != 0) ? !tail_valid_reg : !head_valid_reg);
    assign stop      = halt || rise_late;
    assign armed     = armed_reg;
    assign head_time = head_reg;
    assign head_rise = head_rise_reg;
    assign start     = start_reg;
    assign phase     = phase_reg;
    assign level     = level_reg;

endmodule
