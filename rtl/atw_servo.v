// Atwater-PTP domain servo

`include "atw_defs.vh"

module atw_servo #(
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,

    // Register bus
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,

    // Offset samples from the sync engine
    input  wire                   smp_valid,
    input  wire [ `ATW_SMP_W-1:0] smp_data,
    output wire                   smp_ready,
    input  wire [NUM_DOMAINS-1:0] sync_loss,
    input  wire [NUM_DOMAINS-1:0] sync_uncertain,

    // Clock commands
    output wire                    cmd_valid,
    output wire [  `ATW_DOM_W-1:0] cmd_dom,
    output wire [`ATW_CLKOP_W-1:0] cmd_op,
    output wire [ `ATW_TIME_W-1:0] cmd_value,

    // Multiplier client
    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag,

    // Accepted offsets to the monitor
    output wire                  mon_smp_valid,
    output wire [`ATW_DOM_W-1:0] mon_smp_dom,
    output wire [`ATW_IVL_W-1:0] mon_smp_offset,

    output wire [NUM_DOMAINS*`ATW_SERVO_W-1:0] state,
    output wire [             NUM_DOMAINS-1:0] unusable,
    output wire [              `ATW_IRQ_W-1:0] irq_event
);

    localparam ND = NUM_DOMAINS;
    localparam EW = `ATW_EPOCH_W;
    localparam FW = `ATW_TIME_W;
    localparam SW = `ATW_SERVO_W;
    localparam IW = `ATW_IVL_W;
    localparam AW = `ATW_MUL_A_W;
    localparam PW = `ATW_MUL_P_W;
    localparam TW = `ATW_ARITH_TAG_W;
    localparam DW = `ATW_REG_DATA_W;
    localparam WIN = 5;
    localparam NS_W = `ATW_NS_W;
    localparam SEC_W = `ATW_SEC_W;
    localparam HOLD_W = 24;
    localparam [HOLD_W-1:0] P_HOLD_RESET = 24'd12000;
    localparam [9:0] P_HOLD_OFFSET = 10'h100;

    // Engine steps
    localparam [3:0] ENG_IDLE = 4'd0;
    localparam [3:0] ENG_CHECK = 4'd1;
    localparam [3:0] ENG_MUL_SEC = 4'd2;
    localparam [3:0] ENG_WAIT_SEC = 4'd3;
    localparam [3:0] ENG_GATE = 4'd4;
    localparam [3:0] ENG_MEDIAN = 4'd5;
    localparam [3:0] ENG_DECIDE = 4'd6;
    localparam [3:0] ENG_MUL_P = 4'd7;
    localparam [3:0] ENG_MUL_I = 4'd8;
    localparam [3:0] ENG_WAIT_PI = 4'd9;
    localparam [3:0] ENG_OUTPUT = 4'd10;
    localparam [3:0] ENG_COMMIT = 4'd11;

    // Multiply kinds carried in the tag
    localparam [1:0] KIND_SEC = 2'd0;
    localparam [1:0] KIND_PROP = 2'd1;
    localparam [1:0] KIND_INT = 2'd2;

    localparam [31:0] ONE_SECOND_NS = 32'd1000000000;

    // Engine registers
    reg     [                 3:0] eng_state_reg;
    reg     [                 3:0] eng_state_next;
    reg     [      `ATW_DOM_W-1:0] eng_dom_reg;
    reg     [      `ATW_DOM_W-1:0] eng_dom_next;
    reg     [              FW-1:0] eng_full_reg;
    reg     [              FW-1:0] eng_full_next;
    reg     [              EW-1:0] eng_step_epoch_reg;
    reg     [              EW-1:0] eng_step_epoch_next;
    reg     [              EW-1:0] eng_dom_epoch_reg;
    reg     [              EW-1:0] eng_dom_epoch_next;
    reg                            eng_moved_reg;
    reg     [              IW-1:0] eng_sat_reg;
    reg     [              IW-1:0] eng_sat_next;
    reg     [                 2:0] eng_index_reg;
    reg     [                 2:0] eng_index_next;
    reg     [                 1:0] eng_job_reg;
    reg     [                 1:0] eng_job_next;
    reg     [              AW-1:0] eng_operand_reg;
    reg     [              AW-1:0] eng_operand_next;
    reg     [    `ATW_MUL_B_W-1:0] eng_gain_reg;
    reg     [    `ATW_MUL_B_W-1:0] eng_gain_next;
    reg     [              PW-1:0] eng_prop_reg;
    reg     [              PW-1:0] eng_prop_next;
    reg                            eng_prop_valid_reg;
    reg                            eng_prop_valid_next;
    reg     [              AW-1:0] eng_integral_reg;
    reg     [              AW-1:0] eng_integral_next;
    reg                            eng_integral_valid_reg;
    reg                            eng_integral_valid_next;
    reg     [                31:0] eng_adjust_reg;
    reg     [                31:0] eng_adjust_next;

    // Command and event outputs
    reg                            cmd_valid_reg;
    reg                            cmd_valid_next;
    reg     [      `ATW_DOM_W-1:0] cmd_dom_reg;
    reg     [      `ATW_DOM_W-1:0] cmd_dom_next;
    reg     [    `ATW_CLKOP_W-1:0] cmd_op_reg;
    reg     [    `ATW_CLKOP_W-1:0] cmd_op_next;
    reg     [              FW-1:0] cmd_value_reg;
    reg     [              FW-1:0] cmd_value_next;
    reg                            mon_valid_reg;
    reg     [      `ATW_DOM_W-1:0] mon_dom_reg;
    reg     [              IW-1:0] mon_offset_reg;
    reg                            irq_state_reg;
    reg                            irq_unusable_reg;
    reg                            irq_uncertain_reg;
    reg     [              ND-1:0] unusable_prev_reg;
    reg     [              ND-1:0] uncertain_prev_reg;

    // Register read port
    reg     [              DW-1:0] rdata_reg;
    reg     [              DW-1:0] rdata_next;
    reg                            hit_reg;
    reg                            hit_next;

    // Per-domain views for the engine and the read mux
    wire    [           ND*SW-1:0] dom_state_bus;
    wire    [            ND*3-1:0] dom_count_bus;
    wire    [            ND*3-1:0] dom_median_bus;
    wire    [       ND*WIN*FW-1:0] dom_full_bus;
    wire    [       ND*WIN*IW-1:0] dom_sat_bus;
    wire    [           ND*AW-1:0] dom_integral_bus;
    wire    [              ND-1:0] dom_zero_pending;
    wire    [`ATW_MAX_DOMAINS-1:0] dom_step_wait;
    wire    [              ND-1:0] dom_hold_pending;
    wire    [           ND*32-1:0] dom_hold_adjust_bus;
    reg     [          HOLD_W-1:0] p_hold_reg;
    wire    [`ATW_MAX_DOMAINS-1:0] dom_rst_all;
    wire    [`ATW_MAX_DOMAINS-1:0] sync_loss_all;
    wire    [           ND*DW-1:0] dom_rdata_bus;
    wire    [              ND-1:0] dom_state_change;
    wire    [           ND*31-1:0] cfg_kp_bus;
    wire    [           ND*31-1:0] cfg_ki_bus;
    wire    [           ND*32-1:0] cfg_step_thr_bus;
    wire    [           ND*31-1:0] cfg_clamp_bus;
    wire    [           ND*32-1:0] cfg_lock_thr_bus;
    wire    [           ND*32-1:0] cfg_gate_bus;

    // Engine strobes to the domain state
    reg                            eng_resume;
    reg                            eng_count_sample;
    reg                            eng_count_stale;
    reg                            eng_push;
    reg                            eng_reject;
    reg                            eng_set_median;
    reg                            eng_step;
    reg                            eng_unlock;
    reg                            eng_commit;
    reg                            eng_lock_hit;
    reg                            eng_cmd_fire;

    // Register decode
    wire                           reg_in_window;
    wire    [                 1:0] reg_dom;
    wire    [                 3:0] reg_word;
    wire                           reg_decoded;
    wire                           reg_p_hold;

    integer                        rank_index;
    integer                        zero_index;
    integer                        hold_index;
    genvar d;

    // Decode the servo window
    assign reg_in_window = ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_SERVO);
    assign reg_dom = reg_addr[7:6];
    assign reg_word = reg_addr[5:2];
    assign reg_decoded   = reg_valid && reg_in_window && (reg_addr[9:8] == 2'd0) &&
                           (reg_addr[1:0] == 2'd0) && ({30'd0, reg_dom} < ND);
    assign reg_p_hold = reg_valid && reg_in_window && (reg_addr[9:0] == P_HOLD_OFFSET);

    // Store the proportional hold time, shared by the domains
    always @(posedge clk) begin
        if (!rst_n) begin
            p_hold_reg <= P_HOLD_RESET;
        end else if (reg_p_hold && reg_write) begin
            p_hold_reg <= reg_wdata[HOLD_W-1:0];
        end
    end

    // Select the engine domain
    wire [SW-1:0] cur_state = dom_state_bus[eng_dom_reg*SW+:SW];
    wire [2:0] cur_count = dom_count_bus[eng_dom_reg*3+:3];
    wire [2:0] cur_median = dom_median_bus[eng_dom_reg*3+:3];
    wire [WIN*FW-1:0] cur_full = dom_full_bus[eng_dom_reg*WIN*FW+:WIN*FW];
    wire [WIN*IW-1:0] cur_sat = dom_sat_bus[eng_dom_reg*WIN*IW+:WIN*IW];
    wire [AW-1:0] cur_integral = dom_integral_bus[eng_dom_reg*AW+:AW];
    wire [30:0] cur_kp = cfg_kp_bus[eng_dom_reg*31+:31];
    wire [30:0] cur_ki = cfg_ki_bus[eng_dom_reg*31+:31];
    wire [31:0] cur_step_thr = cfg_step_thr_bus[eng_dom_reg*32+:32];
    wire [30:0] cur_clamp = cfg_clamp_bus[eng_dom_reg*31+:31];
    wire [31:0] cur_lock_thr = cfg_lock_thr_bus[eng_dom_reg*32+:32];
    wire [31:0] cur_gate = cfg_gate_bus[eng_dom_reg*32+:32];
    wire [EW-1:0] cur_step_epoch = dom_step_epoch[eng_dom_reg*EW+:EW];
    wire [EW-1:0] cur_dom_epoch = dom_epoch[eng_dom_reg*EW+:EW];
    wire cur_sync_loss = sync_loss_all[eng_dom_reg];

    // Check the sample epochs against the domain in every cycle and keep a miss
    // until the sample is done, so sixteen steps or resets cannot bring the
    // epochs back into agreement while the sample waits for the multiplier
    wire eng_stale = eng_moved_reg || (eng_step_epoch_reg != cur_step_epoch) ||
                     (eng_dom_epoch_reg != cur_dom_epoch) ||
                     dom_rst_all[eng_dom_reg] || dom_step_wait[eng_dom_reg];
    wire eng_idle_dom = (cur_state == `ATW_SERVO_FREE) || (cur_state == `ATW_SERVO_HOLDOVER);
    wire eng_dom_present = ({30'd0, eng_dom_reg} < ND);

    // Split the sample
    wire [NS_W-1:0] eng_ns = eng_full_reg[`ATW_TIME_NS];
    wire signed [SEC_W-1:0] eng_sec_next = eng_full_next[`ATW_TIME_SEC];
    wire [15:0] eng_frac_high = eng_full_reg[31:16];

    // Register the multiplier response before any arithmetic on it, because
    // the saturation and the integral update take most of a cycle
    reg rsp_valid_reg;
    reg [PW-1:0] rsp_product_reg;
    reg [TW-1:0] rsp_tag_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= mul_rsp_valid;
        end
        rsp_product_reg <= mul_rsp_product;
        rsp_tag_reg     <= mul_rsp_tag;
    end

    // Convert seconds times 1e9 to a 64-bit interval
    wire signed [95:0] sec_scaled = {{16{rsp_product_reg[PW-1]}}, rsp_product_reg} <<< 16;
    wire signed [95:0] sub_second = {48'd0, 2'b00, eng_ns, eng_frac_high};
    wire signed [95:0] wide_offset = sec_scaled + sub_second;
    wire wide_fits = (wide_offset[95:63] == {33{1'b0}}) || (wide_offset[95:63] == {33{1'b1}});
    wire [IW-1:0]       sat_offset = wide_fits ? wide_offset[IW-1:0] :
                                     (wide_offset[95] ? {1'b1, {(IW-1){1'b0}}} :
                                                        {1'b0, {(IW-1){1'b1}}});

    // Compare with the current median
    wire [IW-1:0] median_sat = cur_sat[cur_median*IW+:IW];
    wire signed [IW:0] gate_diff = $signed(
        {eng_sat_reg[IW-1], eng_sat_reg}
    ) - $signed(
        {median_sat[IW-1], median_sat}
    );
    wire [IW:0] gate_mag = gate_diff[IW] ? (~gate_diff + 1'b1) : gate_diff;
    // Gate only while locked, because acquisition moves the offset on purpose
    wire                gate_reject = (cur_state == `ATW_SERVO_LOCKED) &&
                                      (cur_gate != 32'd0) && (cur_count != 3'd0) &&
                                      (gate_mag > {17'd0, cur_gate, 16'd0});

    // Rank one window entry per cycle
    wire [IW-1:0] rank_value = cur_sat[eng_index_reg*IW+:IW];
    reg [2:0] rank;
    always @(*) begin
        rank = 3'd0;
        for (rank_index = 0; rank_index < WIN; rank_index = rank_index + 1) begin
            if ((rank_index < cur_count) && (($signed(
                    cur_sat[rank_index*IW+:IW]
                ) < $signed(
                    rank_value
                )) || ((cur_sat[rank_index*IW+:IW] == rank_value) && (rank_index < eng_index_reg)))
                    ) begin
                rank = rank + 3'd1;
            end
        end
    end
    wire [2:0] median_rank = (cur_count - 3'd1) >> 1;

    // Classify the median
    wire [FW-1:0] median_full = cur_full[cur_median*FW+:FW];
    wire [SEC_W-1:0] median_sec = median_full[`ATW_TIME_SEC];
    wire median_whole = (median_sec != {SEC_W{1'b0}}) && (median_sec != {SEC_W{1'b1}});
    wire [IW-1:0] median_mag = median_sat[IW-1] ? (~median_sat + 1'b1) : median_sat;
    wire median_big = median_whole || (median_mag > {16'd0, cur_step_thr, 16'd0});
    wire median_locked = !median_whole && (median_mag < {16'd0, cur_lock_thr, 16'd0});

    // Negate the median for a step
    wire [NS_W-1:0] median_ns = median_full[`ATW_TIME_NS];
    wire [31:0] median_frac = median_full[`ATW_TIME_FRAC];
    wire median_zero_sub = (median_ns == {NS_W{1'b0}}) && (median_frac == 32'd0);
    wire [SEC_W-1:0] step_sec = median_zero_sub ? (~median_sec + 1'b1) : ~median_sec;
    wire [NS_W-1:0]     step_ns = median_zero_sub ? {NS_W{1'b0}} :
                                  (median_frac == 32'd0) ? (ONE_SECOND_NS[NS_W-1:0] - median_ns) :
                                                           (ONE_SECOND_NS[NS_W-1:0] - median_ns - 1'b1);
    wire [31:0] step_frac = ~median_frac + 1'b1;

    // Saturate the PI input to the operand range
    wire                operand_fits = (median_sat[IW-1:AW-1] == {(IW-AW+1){1'b0}}) ||
                                       (median_sat[IW-1:AW-1] == {(IW-AW+1){1'b1}});
    wire [AW-1:0]       pi_input = operand_fits ? median_sat[AW-1:0] :
                                   (median_sat[IW-1] ? {1'b1, {(AW-1){1'b0}}} :
                                                       {1'b0, {(AW-1){1'b1}}});

    // Update the integral, limited to the clamp in 2^-48 ns per cycle
    wire signed [PW:0] integral_sum = $signed(
        {{(PW - AW + 1) {cur_integral[AW-1]}}, cur_integral}
    ) - $signed(
        {rsp_product_reg[PW-1], rsp_product_reg}
    );
    wire signed [PW:0] integral_limit = $signed({{(PW - 46) {1'b0}}, cur_clamp, 16'd0});
    wire [AW-1:0]       integral_clamped = (integral_sum > integral_limit) ? integral_limit[AW-1:0] :
                                           (integral_sum < -integral_limit) ? (~integral_limit[AW-1:0] + 1'b1) :
                                           integral_sum[AW-1:0];

    // Form the adjust, limited to the clamp in 2^-32 ns per cycle
    // The low 16 bits of the sum are the fraction dropped by the floor
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [PW:0] adjust_sum = $signed(
        {{(PW - AW + 1) {eng_integral_reg[AW-1]}}, eng_integral_reg}
    ) - $signed(
        {eng_prop_reg[PW-1], eng_prop_reg}
    );
    /* verilator lint_on UNUSEDSIGNAL */
    wire signed [PW-16:0] adjust_raw = adjust_sum[PW:16];
    wire signed [PW-16:0] adjust_limit = $signed({{(PW - 46) {1'b0}}, cur_clamp});
    wire [31:0]         adjust_clamped = (adjust_raw > adjust_limit) ? {1'b0, cur_clamp} :
                                         (adjust_raw < -adjust_limit) ? (~{1'b0, cur_clamp} + 1'b1) :
                                         adjust_raw[31:0];

    // Multiplier requests from flops, because a request has only a small
    // share of the cycle before the multiplier grants it
    reg req_valid_reg;
    reg [AW-1:0] req_a_reg;
    reg [AW-1:0] req_a_next;
    reg [`ATW_MUL_B_W-1:0] req_b_reg;
    reg [`ATW_MUL_B_W-1:0] req_b_next;
    reg [TW-1:0] req_tag_reg;
    reg [1:0] req_kind_next;
    always @(*) begin
        req_a_next    = {AW{1'b0}};
        req_b_next    = {`ATW_MUL_B_W{1'b0}};
        req_kind_next = KIND_SEC;
        case (eng_state_next)
            ENG_MUL_SEC: begin
                req_a_next    = eng_sec_next;
                req_b_next    = ONE_SECOND_NS;
                req_kind_next = KIND_SEC;
            end
            ENG_MUL_P: begin
                req_a_next    = eng_operand_next;
                req_b_next    = eng_gain_next;
                req_kind_next = KIND_PROP;
            end
            ENG_MUL_I: begin
                req_a_next    = eng_operand_next;
                req_b_next    = eng_gain_next;
                req_kind_next = KIND_INT;
            end
            default: begin
                req_kind_next = KIND_SEC;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            req_valid_reg <= 1'b0;
            req_a_reg     <= {AW{1'b0}};
            req_b_reg     <= {`ATW_MUL_B_W{1'b0}};
            req_tag_reg   <= {TW{1'b0}};
        end else begin
            req_valid_reg <= (eng_state_next == ENG_MUL_SEC) || (eng_state_next == ENG_MUL_P) ||
                             (eng_state_next == ENG_MUL_I);
            req_a_reg <= req_a_next;
            req_b_reg <= req_b_next;
            req_tag_reg <= {{(TW - 4) {1'b0}}, eng_job_next, req_kind_next};
        end
    end

    assign mul_req_valid = req_valid_reg;
    assign mul_req_a     = req_a_reg;
    assign mul_req_b     = req_b_reg;
    assign mul_req_tag   = req_tag_reg;

    wire rsp_ours = rsp_valid_reg && (rsp_tag_reg[TW-1:2] == {{(TW - 4) {1'b0}}, eng_job_reg});
    wire rsp_sec = rsp_ours && (rsp_tag_reg[1:0] == KIND_SEC);
    wire rsp_prop = rsp_ours && (rsp_tag_reg[1:0] == KIND_PROP);
    wire rsp_int = rsp_ours && (rsp_tag_reg[1:0] == KIND_INT);

    assign smp_ready = (eng_state_reg == ENG_IDLE);

    // Engine sequence
    always @(*) begin
        eng_state_next          = eng_state_reg;
        eng_dom_next            = eng_dom_reg;
        eng_full_next           = eng_full_reg;
        eng_step_epoch_next     = eng_step_epoch_reg;
        eng_dom_epoch_next      = eng_dom_epoch_reg;
        eng_sat_next            = eng_sat_reg;
        eng_index_next          = eng_index_reg;
        eng_job_next            = eng_job_reg;
        eng_operand_next        = eng_operand_reg;
        eng_gain_next           = eng_gain_reg;
        eng_prop_next           = eng_prop_reg;
        eng_prop_valid_next     = eng_prop_valid_reg;
        eng_integral_next       = eng_integral_reg;
        eng_integral_valid_next = eng_integral_valid_reg;
        eng_adjust_next         = eng_adjust_reg;
        eng_resume              = 1'b0;
        eng_count_sample        = 1'b0;
        eng_count_stale         = 1'b0;
        eng_push                = 1'b0;
        eng_reject              = 1'b0;
        eng_set_median          = 1'b0;
        eng_step                = 1'b0;
        eng_unlock              = 1'b0;
        eng_commit              = 1'b0;
        eng_lock_hit            = 1'b0;
        eng_cmd_fire            = 1'b0;

        case (eng_state_reg)
            ENG_IDLE: begin
                if (smp_valid) begin
                    eng_dom_next        = smp_data[`ATW_S_DOM];
                    eng_full_next       = smp_data[`ATW_S_OFFSET];
                    eng_step_epoch_next = smp_data[`ATW_S_STEP_EPOCH];
                    eng_dom_epoch_next  = smp_data[`ATW_S_DOM_EPOCH];
                    eng_job_next        = eng_job_reg + 2'd1;
                    eng_state_next      = ENG_CHECK;
                end
            end

            ENG_CHECK: begin
                eng_count_sample = eng_dom_present;
                if (!eng_dom_present) begin
                    eng_state_next = ENG_IDLE;
                end else if (eng_stale) begin
                    eng_count_stale = 1'b1;
                    eng_state_next  = ENG_IDLE;
                end else if ((cur_state == `ATW_SERVO_FREE) ||
                             ((cur_state == `ATW_SERVO_HOLDOVER) && cur_sync_loss)) begin
                    eng_state_next = ENG_IDLE;
                end else begin
                    eng_resume     = (cur_state == `ATW_SERVO_HOLDOVER);
                    eng_state_next = ENG_MUL_SEC;
                end
            end

            ENG_MUL_SEC: begin
                if (mul_req_ready) begin
                    eng_state_next = ENG_WAIT_SEC;
                end
            end

            ENG_WAIT_SEC: begin
                if (rsp_sec) begin
                    eng_sat_next   = sat_offset;
                    eng_state_next = ENG_GATE;
                end
            end

            ENG_GATE: begin
                eng_index_next = 3'd0;
                if (eng_stale) begin
                    eng_count_stale = 1'b1;
                    eng_state_next  = ENG_IDLE;
                end else if (eng_idle_dom) begin
                    eng_state_next = ENG_IDLE;
                end else if (gate_reject) begin
                    eng_reject     = 1'b1;
                    eng_state_next = ENG_IDLE;
                end else begin
                    eng_push       = 1'b1;
                    eng_state_next = ENG_MEDIAN;
                end
            end

            ENG_MEDIAN: begin
                eng_index_next = eng_index_reg + 3'd1;
                if ((rank == median_rank) || (eng_index_reg >= cur_count - 3'd1) ||
                    (cur_count == 3'd0)) begin
                    eng_set_median = 1'b1;
                    eng_state_next = ENG_DECIDE;
                end
            end

            ENG_DECIDE: begin
                eng_prop_valid_next     = 1'b0;
                eng_integral_valid_next = 1'b0;
                if (eng_stale || (cur_count == 3'd0)) begin
                    eng_count_stale = eng_stale;
                    eng_state_next  = ENG_IDLE;
                end else if (eng_idle_dom) begin
                    eng_state_next = ENG_IDLE;
                end else if (median_big && (cur_state == `ATW_SERVO_ACQUIRE)) begin
                    eng_step       = 1'b1;
                    eng_cmd_fire   = 1'b1;
                    eng_state_next = ENG_IDLE;
                end else if (median_big) begin
                    eng_unlock     = 1'b1;
                    eng_state_next = ENG_IDLE;
                end else begin
                    eng_operand_next = pi_input;
                    eng_gain_next    = {1'b0, cur_kp};
                    eng_state_next   = ENG_MUL_P;
                end
            end

            ENG_MUL_P: begin
                if (mul_req_ready) begin
                    eng_gain_next  = {1'b0, cur_ki};
                    eng_state_next = ENG_MUL_I;
                end
            end

            ENG_MUL_I: begin
                if (rsp_prop) begin
                    eng_prop_next       = rsp_product_reg;
                    eng_prop_valid_next = 1'b1;
                end
                if (mul_req_ready) begin
                    eng_state_next = ENG_WAIT_PI;
                end
            end

            ENG_WAIT_PI: begin
                if (rsp_prop) begin
                    eng_prop_next       = rsp_product_reg;
                    eng_prop_valid_next = 1'b1;
                end
                if (rsp_int) begin
                    eng_integral_next       = integral_clamped;
                    eng_integral_valid_next = 1'b1;
                end
                if (eng_prop_valid_reg && eng_integral_valid_reg) begin
                    eng_state_next = ENG_OUTPUT;
                end
            end

            ENG_OUTPUT: begin
                eng_adjust_next = adjust_clamped;
                eng_state_next  = ENG_COMMIT;
            end

            ENG_COMMIT: begin
                eng_state_next = ENG_IDLE;
                if (eng_stale) begin
                    eng_count_stale = 1'b1;
                end else if (!eng_idle_dom) begin
                    eng_commit   = 1'b1;
                    eng_lock_hit = median_locked;
                    eng_cmd_fire = 1'b1;
                end
            end

            default: begin
                eng_state_next = ENG_IDLE;
            end
        endcase
    end

    // Pick the clock command, engine first, then zero adjusts of freed domains,
    // then integral-only adjusts. The clock ignores commands to a domain in
    // reset, so a zero adjust waits for the reset to end.
    reg [`ATW_DOM_W-1:0] zero_dom;
    reg                  zero_any;
    always @(*) begin
        zero_any = 1'b0;
        zero_dom = {`ATW_DOM_W{1'b0}};
        for (zero_index = ND - 1; zero_index >= 0; zero_index = zero_index - 1) begin
            if (dom_zero_pending[zero_index] && !dom_rst_all[zero_index]) begin
                zero_any = 1'b1;
                zero_dom = zero_index[`ATW_DOM_W-1:0];
            end
        end
    end

    // Pick the lowest domain whose proportional hold has run out
    reg [`ATW_DOM_W-1:0] hold_dom;
    reg                  hold_any;
    always @(*) begin
        hold_any = 1'b0;
        hold_dom = {`ATW_DOM_W{1'b0}};
        for (hold_index = ND - 1; hold_index >= 0; hold_index = hold_index - 1) begin
            if (dom_hold_pending[hold_index]) begin
                hold_any = 1'b1;
                hold_dom = hold_index[`ATW_DOM_W-1:0];
            end
        end
    end
    wire [31:0] hold_value = dom_hold_adjust_bus[hold_dom*32+:32];

    always @(*) begin
        cmd_valid_next = 1'b0;
        cmd_dom_next   = cmd_dom_reg;
        cmd_op_next    = cmd_op_reg;
        cmd_value_next = cmd_value_reg;
        if (eng_cmd_fire && eng_step) begin
            cmd_valid_next = 1'b1;
            cmd_dom_next   = eng_dom_reg;
            cmd_op_next    = `ATW_CLKOP_STEP;
            cmd_value_next = {step_sec, step_ns, step_frac};
        end else if (eng_cmd_fire) begin
            cmd_valid_next = 1'b1;
            cmd_dom_next   = eng_dom_reg;
            cmd_op_next    = `ATW_CLKOP_FREQ;
            cmd_value_next = {{(FW - 32) {eng_adjust_reg[31]}}, eng_adjust_reg};
        end else if (zero_any) begin
            cmd_valid_next = 1'b1;
            cmd_dom_next   = zero_dom;
            cmd_op_next    = `ATW_CLKOP_FREQ;
            cmd_value_next = {FW{1'b0}};
        end else if (hold_any) begin
            cmd_valid_next = 1'b1;
            cmd_dom_next   = hold_dom;
            cmd_op_next    = `ATW_CLKOP_FREQ;
            cmd_value_next = {{(FW - 32) {hold_value[31]}}, hold_value};
        end
    end

    wire zero_fire = zero_any && !eng_cmd_fire;
    wire hold_fire = hold_any && !zero_any && !eng_cmd_fire;

    // Per-domain state, configuration and counters
    generate
        for (d = ND; d < `ATW_MAX_DOMAINS; d = d + 1) begin : g_absent
            assign dom_step_wait[d] = 1'b0;
            assign dom_rst_all[d]   = 1'b0;
            assign sync_loss_all[d] = 1'b0;
        end

        for (d = 0; d < ND; d = d + 1) begin : g_dom
            atw_servo_dom #(
                .HOLD_W(HOLD_W)
            ) u_dom (
                .clk             (clk),
                .rst_n           (rst_n),
                .dom_rst         (dom_rst[d]),
                .sync_loss       (sync_loss[d]),
                .sync_uncertain  (sync_uncertain[d]),
                .step_epoch      (dom_step_epoch[d*EW+:EW]),
                .reg_select      (reg_decoded && (reg_dom == d)),
                .reg_write       (reg_write),
                .reg_word        (reg_word),
                .reg_wdata       (reg_wdata),
                .reg_value       (dom_rdata_bus[d*DW+:DW]),
                .engine_here     (eng_dom_reg == d),
                .eng_resume      (eng_resume),
                .eng_count_sample(eng_count_sample),
                .eng_count_stale (eng_count_stale),
                .eng_push        (eng_push),
                .eng_reject      (eng_reject),
                .eng_set_median  (eng_set_median),
                .eng_step        (eng_step),
                .eng_unlock      (eng_unlock),
                .eng_commit      (eng_commit),
                .eng_lock_hit    (eng_lock_hit),
                .eng_full        (eng_full_reg),
                .eng_sat         (eng_sat_reg),
                .eng_index       (eng_index_reg),
                .eng_integral    (eng_integral_reg),
                .eng_adjust      (eng_adjust_reg),
                .zero_taken      (zero_fire && (zero_dom == d)),
                .p_hold          (p_hold_reg),
                .hold_taken      (hold_fire && (hold_dom == d)),
                .state           (dom_state_bus[d*SW+:SW]),
                .state_change    (dom_state_change[d]),
                .unusable        (unusable[d]),
                .count           (dom_count_bus[d*3+:3]),
                .median          (dom_median_bus[d*3+:3]),
                .window_full     (dom_full_bus[d*WIN*FW+:WIN*FW]),
                .window_sat      (dom_sat_bus[d*WIN*IW+:WIN*IW]),
                .integral        (dom_integral_bus[d*AW+:AW]),
                .zero_pending    (dom_zero_pending[d]),
                .step_wait       (dom_step_wait[d]),
                .hold_pending    (dom_hold_pending[d]),
                .hold_adjust     (dom_hold_adjust_bus[d*32+:32]),
                .cfg_kp          (cfg_kp_bus[d*31+:31]),
                .cfg_ki          (cfg_ki_bus[d*31+:31]),
                .cfg_step_thr    (cfg_step_thr_bus[d*32+:32]),
                .cfg_clamp       (cfg_clamp_bus[d*31+:31]),
                .cfg_lock_thr    (cfg_lock_thr_bus[d*32+:32]),
                .cfg_gate        (cfg_gate_bus[d*32+:32])
            );

            assign dom_rst_all[d]   = dom_rst[d];
            assign sync_loss_all[d] = sync_loss[d];
            assign state[d*SW+:SW]  = dom_state_bus[d*SW+:SW];
        end
    endgenerate

    // Register read response
    always @(*) begin
        hit_next   = reg_decoded || reg_p_hold;
        rdata_next = {DW{1'b0}};
        if (reg_decoded && !reg_write) begin
            rdata_next = dom_rdata_bus[reg_dom*DW+:DW];
        end else if (reg_p_hold && !reg_write) begin
            rdata_next = {{(DW - HOLD_W) {1'b0}}, p_hold_reg};
        end
    end

    // Sequential state
    always @(posedge clk) begin
        if (!rst_n) begin
            eng_state_reg          <= ENG_IDLE;
            eng_dom_reg            <= {`ATW_DOM_W{1'b0}};
            eng_step_epoch_reg     <= {EW{1'b0}};
            eng_dom_epoch_reg      <= {EW{1'b0}};
            eng_moved_reg          <= 1'b0;
            eng_index_reg          <= 3'd0;
            eng_job_reg            <= 2'd0;
            eng_prop_valid_reg     <= 1'b0;
            eng_integral_valid_reg <= 1'b0;
            cmd_valid_reg          <= 1'b0;
            cmd_dom_reg            <= {`ATW_DOM_W{1'b0}};
            cmd_op_reg             <= `ATW_CLKOP_FREQ;
            mon_valid_reg          <= 1'b0;
            mon_dom_reg            <= {`ATW_DOM_W{1'b0}};
            irq_state_reg          <= 1'b0;
            irq_unusable_reg       <= 1'b0;
            irq_uncertain_reg      <= 1'b0;
            unusable_prev_reg      <= {ND{1'b0}};
            uncertain_prev_reg     <= {ND{1'b0}};
            rdata_reg              <= {DW{1'b0}};
            hit_reg                <= 1'b0;
        end else begin
            eng_state_reg          <= eng_state_next;
            eng_dom_reg            <= eng_dom_next;
            eng_step_epoch_reg     <= eng_step_epoch_next;
            eng_dom_epoch_reg      <= eng_dom_epoch_next;
            eng_moved_reg          <= (eng_state_reg != ENG_IDLE) && eng_stale;
            eng_index_reg          <= eng_index_next;
            eng_job_reg            <= eng_job_next;
            eng_prop_valid_reg     <= eng_prop_valid_next;
            eng_integral_valid_reg <= eng_integral_valid_next;
            cmd_valid_reg          <= cmd_valid_next;
            cmd_dom_reg            <= cmd_dom_next;
            cmd_op_reg             <= cmd_op_next;
            mon_valid_reg          <= eng_push;
            mon_dom_reg            <= eng_push ? eng_dom_reg : mon_dom_reg;
            irq_state_reg          <= |dom_state_change;
            irq_unusable_reg       <= |(unusable & ~unusable_prev_reg);
            irq_uncertain_reg      <= |(sync_uncertain & ~uncertain_prev_reg);
            unusable_prev_reg      <= unusable;
            uncertain_prev_reg     <= sync_uncertain;
            rdata_reg              <= rdata_next;
            hit_reg                <= hit_next;
        end
    end

    // Datapath registers qualified by the engine step
    always @(posedge clk) begin
        eng_full_reg     <= eng_full_next;
        eng_sat_reg      <= eng_sat_next;
        eng_operand_reg  <= eng_operand_next;
        eng_gain_reg     <= eng_gain_next;
        eng_prop_reg     <= eng_prop_next;
        eng_integral_reg <= eng_integral_next;
        eng_adjust_reg   <= eng_adjust_next;
        cmd_value_reg    <= cmd_value_next;
        mon_offset_reg   <= eng_push ? eng_sat_reg : mon_offset_reg;
    end

    assign cmd_valid = cmd_valid_reg;
    assign cmd_dom = cmd_dom_reg;
    assign cmd_op = cmd_op_reg;
    assign cmd_value = cmd_value_reg;
    assign mon_smp_valid = mon_valid_reg;
    assign mon_smp_dom = mon_dom_reg;
    assign mon_smp_offset = mon_offset_reg;
    assign irq_event      = ({{(`ATW_IRQ_W-1){1'b0}}, irq_state_reg} << `ATW_IRQ_SERVO_STATE) |
                            ({{(`ATW_IRQ_W-1){1'b0}}, irq_unusable_reg} << `ATW_IRQ_UNUSABLE) |
                            ({{(`ATW_IRQ_W-1){1'b0}}, irq_uncertain_reg} << `ATW_IRQ_UNCERTAIN);
    assign reg_rdata = rdata_reg;
    assign reg_hit = hit_reg;

endmodule
