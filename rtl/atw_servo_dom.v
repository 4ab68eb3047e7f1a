// Atwater-PTP servo state of one domain

`include "atw_defs.vh"

module atw_servo_dom #(
    parameter HOLD_W = 24
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    dom_rst,
    input wire                    sync_loss,
    input wire                    sync_uncertain,
    input wire [`ATW_EPOCH_W-1:0] step_epoch,

    // Register access decoded for this domain
    input  wire                       reg_select,
    input  wire                       reg_write,
    input  wire [                3:0] reg_word,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_value,

    // Engine results for this domain
    input wire                    engine_here,
    input wire                    eng_resume,
    input wire                    eng_count_sample,
    input wire                    eng_count_stale,
    input wire                    eng_push,
    input wire                    eng_reject,
    input wire                    eng_set_median,
    input wire                    eng_step,
    input wire                    eng_unlock,
    input wire                    eng_commit,
    input wire                    eng_lock_hit,
    input wire [ `ATW_TIME_W-1:0] eng_full,
    input wire [  `ATW_IVL_W-1:0] eng_sat,
    input wire [             2:0] eng_index,
    input wire [`ATW_MUL_A_W-1:0] eng_integral,
    input wire [            31:0] eng_adjust,
    input wire                    zero_taken,
    input wire [      HOLD_W-1:0] p_hold,
    input wire                    hold_taken,

    // State seen by the engine
    output wire [ `ATW_SERVO_W-1:0] state,
    output wire                     state_change,
    output wire                     unusable,
    output wire [              2:0] count,
    output wire [              2:0] median,
    output wire [5*`ATW_TIME_W-1:0] window_full,
    output wire [ 5*`ATW_IVL_W-1:0] window_sat,
    output wire [ `ATW_MUL_A_W-1:0] integral,
    output wire                     zero_pending,
    output wire                     step_wait,
    output wire                     hold_pending,
    output wire [             31:0] hold_adjust,

    // Settings
    output wire [30:0] cfg_kp,
    output wire [30:0] cfg_ki,
    output wire [31:0] cfg_step_thr,
    output wire [30:0] cfg_clamp,
    output wire [31:0] cfg_lock_thr,
    output wire [31:0] cfg_gate
);

    localparam EW = `ATW_EPOCH_W;
    localparam FW = `ATW_TIME_W;
    localparam SW = `ATW_SERVO_W;
    localparam IW = `ATW_IVL_W;
    localparam AW = `ATW_MUL_A_W;
    localparam DW = `ATW_REG_DATA_W;
    localparam WIN = 5;

    // Register words
    localparam [3:0] R_CFG = 4'h0;
    localparam [3:0] R_KP = 4'h1;
    localparam [3:0] R_KI = 4'h2;
    localparam [3:0] R_STEP_THR = 4'h3;
    localparam [3:0] R_FREQ_CLAMP = 4'h4;
    localparam [3:0] R_LOCK_THR = 4'h5;
    localparam [3:0] R_GATE = 4'h6;
    localparam [3:0] R_LIMITS = 4'h7;
    localparam [3:0] R_STATUS = 4'h8;
    localparam [3:0] R_FREQ_ADJ = 4'h9;
    localparam [3:0] R_OFFSET_LO = 4'hA;
    localparam [3:0] R_OFFSET_HI = 4'hB;
    localparam [3:0] R_SAMPLES = 4'hC;
    localparam [3:0] R_STALE = 4'hD;
    localparam [3:0] R_REJECTED = 4'hE;
    localparam [3:0] R_STEPS = 4'hF;

    wire reg_wr = reg_select && reg_write;

    reg enable_reg;
    reg [2:0] window_reg;
    reg [30:0] kp_reg;
    reg [30:0] ki_reg;
    reg [31:0] step_thr_reg;
    reg [30:0] clamp_reg;
    reg [31:0] lock_thr_reg;
    reg [31:0] gate_reg;
    reg [15:0] lock_count_cfg_reg;
    reg [15:0] reject_limit_reg;

    reg [SW-1:0] state_reg;
    reg [SW-1:0] state_next;
    reg [SW-1:0] state_prev_reg;
    reg [2:0] count_reg;
    reg [2:0] count_next;
    reg [2:0] write_ptr_reg;
    reg [2:0] write_ptr_next;
    reg [2:0] median_reg;
    reg [2:0] median_next;
    reg [WIN*FW-1:0] full_reg;
    reg [WIN*FW-1:0] full_next;
    reg [WIN*IW-1:0] sat_reg;
    reg [WIN*IW-1:0] sat_next;
    reg [AW-1:0] integral_reg;
    reg [AW-1:0] integral_next;
    reg [31:0] adjust_reg;
    reg [31:0] adjust_next;
    reg [15:0] lock_run_reg;
    reg [15:0] lock_run_next;
    reg [15:0] reject_run_reg;
    reg [15:0] reject_run_next;
    reg unusable_reg;
    reg unusable_next;
    reg zero_pending_reg;
    reg zero_pending_next;
    reg step_wait_reg;
    reg hold_armed_reg;
    reg hold_armed_next;
    reg [HOLD_W-1:0] hold_count_reg;
    reg [HOLD_W-1:0] hold_count_next;
    reg hold_pending_reg;
    reg hold_pending_next;
    reg [31:0] hold_adjust_reg;
    reg [EW-1:0] seen_epoch_reg;
    reg [IW-1:0] last_offset_reg;
    reg [31:0] offset_hi_latch_reg;
    reg [31:0] samples_reg;
    reg [31:0] stale_reg;
    reg [31:0] rejected_reg;
    reg [31:0] steps_reg;

    wire go_free = dom_rst || !enable_reg;
    wire [2:0] window_size = (window_reg == 3'd5) ? 3'd5 : (window_reg == 3'd3) ? 3'd3 : 3'd1;
    wire       reject_trip = (reject_limit_reg != 16'd0) &&
                             ({1'b0, reject_run_reg} + 17'd1 >= {1'b0, reject_limit_reg});

    // Configuration registers
    always @(posedge clk) begin
        if (!rst_n) begin
            enable_reg         <= 1'b1;
            window_reg         <= 3'd1;
            kp_reg             <= 31'h0003_0000;
            ki_reg             <= 31'h0000_8000;
            step_thr_reg       <= 32'd1000;
            clamp_reg          <= 31'h0100_0000;
            lock_thr_reg       <= 32'd50;
            gate_reg           <= 32'd0;
            lock_count_cfg_reg <= 16'd8;
            reject_limit_reg   <= 16'd8;
        end else if (reg_wr) begin
            case (reg_word)
                R_CFG: begin
                    enable_reg <= reg_wdata[0];
                    window_reg <= reg_wdata[10:8];
                end
                R_KP:         kp_reg <= reg_wdata[30:0];
                R_KI:         ki_reg <= reg_wdata[30:0];
                R_STEP_THR:   step_thr_reg <= reg_wdata;
                R_FREQ_CLAMP: clamp_reg <= reg_wdata[30:0];
                R_LOCK_THR:   lock_thr_reg <= reg_wdata;
                R_GATE:       gate_reg <= reg_wdata;
                R_LIMITS: begin
                    lock_count_cfg_reg <= reg_wdata[15:0];
                    reject_limit_reg   <= reg_wdata[31:16];
                end
                default: begin
                end
            endcase
        end
    end

    // Clamp the integral part for the hold command
    wire signed [31:0] integral_whole = integral_reg[AW-1:AW-32];
    wire signed [31:0] clamp_signed = {1'b0, clamp_reg};
    wire [31:0]        hold_adjust_next = (integral_whole > clamp_signed) ? clamp_signed :
                                          (integral_whole < -clamp_signed) ? -clamp_signed :
                                          integral_whole;

    // Loop state
    always @(*) begin
        state_next        = state_reg;
        count_next        = count_reg;
        write_ptr_next    = write_ptr_reg;
        median_next       = median_reg;
        full_next         = full_reg;
        sat_next          = sat_reg;
        integral_next     = integral_reg;
        adjust_next       = adjust_reg;
        lock_run_next     = lock_run_reg;
        reject_run_next   = reject_run_reg;
        unusable_next     = unusable_reg;
        zero_pending_next = zero_pending_reg && !zero_taken;
        hold_armed_next   = hold_armed_reg;
        hold_count_next   = hold_count_reg;
        hold_pending_next = hold_pending_reg && !hold_taken;

        // Count down the proportional hold
        if (hold_armed_reg) begin
            if (hold_count_reg == {HOLD_W{1'b0}}) begin
                hold_armed_next   = 1'b0;
                hold_pending_next = 1'b1;
            end else begin
                hold_count_next = hold_count_reg - 1'b1;
            end
        end

        // Keep the integral part once the hold has run out
        if (hold_taken) begin
            adjust_next = hold_adjust_reg;
        end

        // Apply the engine result
        if (engine_here && eng_resume) begin
            state_next = `ATW_SERVO_ACQUIRE;
        end
        if (engine_here && eng_reject) begin
            reject_run_next = reject_run_reg + 16'd1;
            if (reject_trip) begin
                reject_run_next = 16'd0;
                unusable_next   = 1'b1;
                count_next      = 3'd0;
                write_ptr_next  = 3'd0;
                lock_run_next   = 16'd0;
                state_next      = `ATW_SERVO_ACQUIRE;
            end
        end
        if (engine_here && eng_push) begin
            reject_run_next = 16'd0;
            unusable_next = 1'b0;
            full_next[write_ptr_reg*FW+:FW] = eng_full;
            sat_next[write_ptr_reg*IW+:IW] = eng_sat;
            write_ptr_next = (write_ptr_reg + 3'd1 >= window_size) ? 3'd0 : write_ptr_reg + 3'd1;
            count_next = (count_reg >= window_size) ? window_size : count_reg + 3'd1;
        end
        if (engine_here && eng_set_median) begin
            median_next = eng_index;
        end
        if (engine_here && eng_step) begin
            count_next     = 3'd0;
            write_ptr_next = 3'd0;
            lock_run_next  = 16'd0;
        end
        // Treat a large median while locked as an abnormal timestamp
        if (engine_here && eng_unlock) begin
            lock_run_next   = 16'd0;
            reject_run_next = 16'd0;
            unusable_next   = 1'b1;
            state_next      = `ATW_SERVO_ACQUIRE;
        end
        if (engine_here && eng_commit) begin
            integral_next     = eng_integral;
            adjust_next       = eng_adjust;
            hold_armed_next   = (p_hold != {HOLD_W{1'b0}});
            hold_count_next   = p_hold;
            hold_pending_next = 1'b0;
            if (eng_lock_hit) begin
                lock_run_next = (lock_run_reg == 16'hFFFF) ? lock_run_reg : lock_run_reg + 16'd1;
                if ((state_reg == `ATW_SERVO_ACQUIRE) &&
                    ({1'b0, lock_run_reg} + 17'd1 >= {1'b0, lock_count_cfg_reg})) begin
                    state_next = `ATW_SERVO_LOCKED;
                end
            end else begin
                lock_run_next = 16'd0;
            end
        end

        // Empty the window after any step of the domain clock or a new size
        if ((step_epoch != seen_epoch_reg) || (reg_wr && (reg_word == R_CFG))) begin
            count_next     = 3'd0;
            write_ptr_next = 3'd0;
        end

        // Hold over while sync is lost
        if (sync_loss && ((state_reg == `ATW_SERVO_ACQUIRE) ||
                             (state_reg == `ATW_SERVO_LOCKED))) begin
            state_next        = `ATW_SERVO_HOLDOVER;
            count_next        = 3'd0;
            write_ptr_next    = 3'd0;
            lock_run_next     = 16'd0;
            reject_run_next   = 16'd0;
            hold_armed_next   = 1'b0;
            hold_pending_next = 1'b0;
        end

        // Leave free-run once enabled
        if (state_reg == `ATW_SERVO_FREE) begin
            state_next = `ATW_SERVO_ACQUIRE;
        end

        // Free-run while disabled or in reset
        if (go_free) begin
            state_next = `ATW_SERVO_FREE;
            count_next = 3'd0;
            write_ptr_next = 3'd0;
            integral_next = {AW{1'b0}};
            adjust_next = 32'd0;
            lock_run_next = 16'd0;
            reject_run_next = 16'd0;
            unusable_next = 1'b0;
            hold_armed_next = 1'b0;
            hold_pending_next = 1'b0;
            zero_pending_next = (state_reg != `ATW_SERVO_FREE) || (zero_pending_reg && !zero_taken);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= `ATW_SERVO_FREE;
            state_prev_reg   <= `ATW_SERVO_FREE;
            count_reg        <= 3'd0;
            write_ptr_reg    <= 3'd0;
            median_reg       <= 3'd0;
            integral_reg     <= {AW{1'b0}};
            adjust_reg       <= 32'd0;
            lock_run_reg     <= 16'd0;
            reject_run_reg   <= 16'd0;
            unusable_reg     <= 1'b0;
            zero_pending_reg <= 1'b0;
            seen_epoch_reg   <= {EW{1'b0}};
            step_wait_reg    <= 1'b0;
            hold_armed_reg   <= 1'b0;
            hold_count_reg   <= {HOLD_W{1'b0}};
            hold_pending_reg <= 1'b0;
            hold_adjust_reg  <= 32'd0;
        end else begin
            state_reg        <= state_next;
            state_prev_reg   <= state_reg;
            count_reg        <= count_next;
            write_ptr_reg    <= write_ptr_next;
            median_reg       <= median_next;
            integral_reg     <= integral_next;
            adjust_reg       <= adjust_next;
            lock_run_reg     <= lock_run_next;
            reject_run_reg   <= reject_run_next;
            unusable_reg     <= unusable_next;
            zero_pending_reg <= zero_pending_next;
            seen_epoch_reg   <= step_epoch;
            hold_armed_reg   <= hold_armed_next;
            hold_count_reg   <= hold_count_next;
            hold_pending_reg <= hold_pending_next;
            hold_adjust_reg  <= hold_adjust_next;

            // Hold off samples until the clock has taken the step
            if (go_free || (step_epoch != seen_epoch_reg)) begin
                step_wait_reg <= 1'b0;
            end else if (engine_here && eng_step) begin
                step_wait_reg <= 1'b1;
            end
        end
    end

    // Window contents need no reset because count_reg qualifies them
    always @(posedge clk) begin
        full_reg <= full_next;
        sat_reg  <= sat_next;
    end

    // Last accepted offset and counters
    wire [31:0] samples_next = count_step(
        samples_reg, reg_wr && (reg_word == R_SAMPLES), engine_here && eng_count_sample
    );
    wire [31:0] stale_next = count_step(
        stale_reg, reg_wr && (reg_word == R_STALE), engine_here && eng_count_stale
    );
    wire [31:0] rejected_next = count_step(
        rejected_reg, reg_wr && (reg_word == R_REJECTED), engine_here && eng_reject
    );
    wire [31:0] steps_next = count_step(
        steps_reg, reg_wr && (reg_word == R_STEPS), engine_here && eng_step
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            last_offset_reg     <= {IW{1'b0}};
            offset_hi_latch_reg <= 32'd0;
            samples_reg         <= 32'd0;
            stale_reg           <= 32'd0;
            rejected_reg        <= 32'd0;
            steps_reg           <= 32'd0;
        end else begin
            if (engine_here && eng_push) begin
                last_offset_reg <= eng_sat;
            end
            if (reg_select && !reg_write && (reg_word == R_OFFSET_LO)) begin
                offset_hi_latch_reg <= last_offset_reg[63:32];
            end
            samples_reg  <= samples_next;
            stale_reg    <= stale_next;
            rejected_reg <= rejected_next;
            steps_reg    <= steps_next;
        end
    end

    // Read mux
    reg [DW-1:0] read_value;
    always @(*) begin
        case (reg_word)
            R_CFG: read_value = {21'd0, window_reg, 7'd0, enable_reg};
            R_KP: read_value = {1'b0, kp_reg};
            R_KI: read_value = {1'b0, ki_reg};
            R_STEP_THR: read_value = step_thr_reg;
            R_FREQ_CLAMP: read_value = {1'b0, clamp_reg};
            R_LOCK_THR: read_value = lock_thr_reg;
            R_GATE: read_value = gate_reg;
            R_LIMITS: read_value = {reject_limit_reg, lock_count_cfg_reg};
            R_STATUS:
            read_value = {25'd0, sync_uncertain, unusable_reg, sync_loss, 2'd0, state_reg};
            R_FREQ_ADJ: read_value = adjust_reg;
            R_OFFSET_LO: read_value = last_offset_reg[31:0];
            R_OFFSET_HI: read_value = offset_hi_latch_reg;
            R_SAMPLES: read_value = samples_reg;
            R_STALE: read_value = stale_reg;
            R_REJECTED: read_value = rejected_reg;
            default: read_value = steps_reg;
        endcase
    end

    assign reg_value    = read_value;
    assign state        = state_reg;
    assign state_change = (state_reg != state_prev_reg);
    assign unusable     = unusable_reg;
    assign count        = count_reg;
    assign median       = median_reg;
    assign window_full  = full_reg;
    assign window_sat   = sat_reg;
    assign integral     = integral_reg;
    assign zero_pending = zero_pending_reg;
    assign step_wait    = step_wait_reg;
    assign hold_pending = hold_pending_reg;
    assign hold_adjust  = hold_adjust_reg;
    assign cfg_kp       = kp_reg;
    assign cfg_ki       = ki_reg;
    assign cfg_step_thr = step_thr_reg;
    assign cfg_clamp    = clamp_reg;
    assign cfg_lock_thr = lock_thr_reg;
    assign cfg_gate     = gate_reg;

    // Saturating counter with clear on write
    function [31:0] count_step;
        input [31:0] value;
        input clear;
        input increment;
        begin
            if (clear) begin
                count_step = {31'd0, increment};
            end else if (increment && (value != 32'hFFFF_FFFF)) begin
                count_step = value + 32'd1;
            end else begin
                count_step = value;
            end
        end
    endfunction

endmodule
