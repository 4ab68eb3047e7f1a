// Editor rate product

`include "atw_defs.vh"

module atw_edit_rate #(
    parameter PLANS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ATW_PORT_W-1:0] port_index,
    input wire                   port_rst,
    input wire                   port_speed,

    input wire                       reg_valid,
    input wire                       reg_write,
    input wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input wire [`ATW_REG_DATA_W-1:0] reg_wdata,

    // verilator lint_off UNUSEDSIGNAL
    // Fraction bits below 2^-16 ns are dropped by the timestamp format
    input wire [`ATW_TIME_W-1:0] local_time,
    // verilator lint_on UNUSEDSIGNAL

    input wire                    open_valid,
    input wire                    open_plan,
    input wire [   `ATW_TS_W-1:0] open_anchor,
    input wire                    arm_valid,
    input wire                    arm_plan,
    input wire [ `ATW_RATE_W-1:0] arm_rate,
    input wire                    sent_valid,
    input wire                    phase_valid,
    input wire [`ATW_PHASE_W-1:0] phase,
    input wire                    head_plan,

    output wire                        head_run_ok,
    output wire [      `ATW_IVL_W-1:0] head_run,
    output wire                        head_prod_ready,
    output wire [`ATW_EDIT_PROD_W-1:0] head_prod,
    output wire [`ATW_EDIT_PROD_W-1:0] head_acc,

    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The low product bits never carry into the rounded sum
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag
);

    localparam IW = `ATW_IVL_W;
    localparam PW = `ATW_MUL_P_W;
    localparam AW = `ATW_MUL_A_W;
    localparam RW = `ATW_RATE_W;
    localparam TAGW = `ATW_ARITH_TAG_W;
    localparam RUN_W = 50;
    localparam DIFF_W = `ATW_NS_W + `ATW_TS_FRAC_W + 1;
    localparam LOW_W = `ATW_EDIT_LOW_W;
    localparam SUM_W = `ATW_EDIT_PROD_W;

    // 25 x rate and its multiple by a phase
    localparam R25_W = RW + 5;
    localparam PHASE_SUM_W = R25_W + `ATW_PHASE_W;

    // One cycle of 12.5 ns and one second, in 2^-16 ns
    localparam [RUN_W-1:0] CYCLE = 50'd819200;
    localparam [RUN_W-1:0] SUB_PER_SEC = 50'd65536000000000;
    localparam [RUN_W-1:0] START_SAME = {CYCLE[RUN_W-2:0], 1'b0};
    localparam [RUN_W-1:0] START_WRAP = SUB_PER_SEC + {CYCLE[RUN_W-2:0], 1'b0};

    // TX latency registers of the TSU, shadowed from the register bus
    wire [15:0] tsu_window = `ATW_WIN_PORT0 + {{(6 - `ATW_PORT_W) {1'b0}}, port_index, 10'd0} + `ATW_PWIN_TSU;
    localparam [7:0] OFF_TX_LAT_1G = 8'h08;
    localparam [7:0] OFF_TX_LAT_100M = 8'h0C;

    integer i;

    reg [31:0] lat_1g_reg;
    reg [31:0] lat_100m_reg;

    // Residence of the frame start, held at the cycle of opening
    reg init_valid_reg;
    reg init_plan_reg;
    reg init_ok_reg;
    reg init_wrap_reg;
    reg [DIFF_W-1:0] init_diff_reg;

    // Per plan
    reg [PLANS-1:0] run_valid_reg;
    reg [PLANS-1:0] run_valid_next;
    reg [PLANS-1:0] run_ok_reg;
    reg [PLANS-1:0] run_ok_next;
    reg [PLANS*RUN_W-1:0] run_reg;
    reg [PLANS*RUN_W-1:0] run_next;
    reg [PLANS-1:0] sent_reg;
    reg [PLANS-1:0] sent_next;
    reg [PLANS-1:0] armed_reg;
    reg [PLANS-1:0] armed_next;
    reg [PLANS-1:0] issued_reg;
    reg [PLANS-1:0] issued_next;
    reg [PLANS-1:0] prod_valid_reg;
    reg [PLANS-1:0] prod_valid_next;
    reg [PLANS*RW-1:0] rate_reg;
    reg [PLANS*RW-1:0] rate_next;
    reg [PLANS*R25_W-1:0] rate25_reg;
    reg [PLANS*R25_W-1:0] rate25_next;
    reg [PLANS*SUM_W-1:0] acc_reg;
    reg [PLANS*SUM_W-1:0] acc_next;
    reg [PLANS*TAGW-1:0] tag_reg;
    reg [PLANS*TAGW-1:0] tag_next;
    reg [PLANS-1:0] step_due_reg;
    reg [PLANS-1:0] step_due_next;
    reg [PLANS-1:0] step_owed_reg;
    reg [PLANS-1:0] step_owed_next;
    reg [PLANS-1:0] phase_owed_reg;
    reg [PLANS-1:0] phase_owed_next;

    // Departure phase, added one cycle after it is known
    reg phase_valid_reg;
    reg phase_plan_reg;
    reg [`ATW_PHASE_W-1:0] phase_reg;

    // Request
    reg req_valid_reg;
    reg req_valid_next;
    reg [AW-1:0] req_a_reg;
    reg [AW-1:0] req_a_next;
    reg [RW-1:0] req_b_reg;
    reg [RW-1:0] req_b_next;
    reg [TAGW-1:0] req_tag_reg;
    reg [TAGW-1:0] req_tag_next;
    reg [TAGW-2:0] count_reg;
    reg [TAGW-2:0] count_next;

    reg [DIFF_W-1:0] open_diff;
    reg open_wrap;
    reg open_ok;
    reg [RUN_W-1:0] start_run;
    reg [31:0] lat;
    reg [R25_W-1:0] arm_rate25;
    reg [R25_W-1:0] rate25;
    reg [RUN_W-1:0] run;
    reg [R25_W-1:0] phase_rate_in;
    reg [R25_W+1:0] phase_rate_three;
    reg [R25_W+1:0] phase_rate_low;
    reg [R25_W+1:0] phase_rate_high;
    reg [PHASE_SUM_W-1:0] phase_rate;
    reg [RUN_W-1:0] phase_time;
    reg [PLANS-1:0] want;
    reg [PLANS-1:0] armed;
    reg [PLANS*RW-1:0] rates;
    reg [PLANS-1:0] bump;
    reg [PLANS-1:0] grow;
    reg [PLANS-1:0] phase_add;
    reg [PLANS-1:0] hit;
    reg [SUM_W-1:0] acc_step;
    reg [PLANS*RUN_W-1:0] run_moved;
    reg pick;
    reg issue;

    wire lat_write = reg_valid && reg_write && (reg_addr & 16'hFF00) == tsu_window;
    wire [`ATW_TS_W-1:0] now = local_time[`ATW_TIME_W-1-:`ATW_TS_W];
    wire req_free = !req_valid_reg || mul_req_ready;

    assign mul_req_valid = req_valid_reg;
    assign mul_req_a     = req_a_reg;
    assign mul_req_b     = req_b_reg;
    assign mul_req_tag   = req_tag_reg;

    // Shadow the TX latency writes
    always @(posedge clk) begin
        if (!rst_n) begin
            lat_1g_reg   <= 32'd0;
            lat_100m_reg <= 32'd0;
        end else if (lat_write) begin
            if (reg_addr[7:0] == OFF_TX_LAT_1G) begin
                lat_1g_reg <= reg_wdata;
            end
            if (reg_addr[7:0] == OFF_TX_LAT_100M) begin
                lat_100m_reg <= reg_wdata;
            end
        end
    end

    // Local time minus anchor at the opening cycle
    always @(*) begin
        open_diff = {1'b0, now[`ATW_TS_NS], now[`ATW_TS_FRAC]} -
                    {1'b0, open_anchor[`ATW_TS_NS], open_anchor[`ATW_TS_FRAC]};
        open_wrap = now[`ATW_TS_SEC] == open_anchor[`ATW_TS_SEC] + 1'b1;
        open_ok = open_wrap || (now[`ATW_TS_SEC] == open_anchor[`ATW_TS_SEC]);
        lat = (port_speed == `ATW_SPEED_1G) ? lat_1g_reg : lat_100m_reg;
        start_run = {{(RUN_W-DIFF_W){init_diff_reg[DIFF_W-1]}}, init_diff_reg} +
                    {{(RUN_W-32){1'b0}}, lat} + (init_wrap_reg ? START_WRAP : START_SAME);
    end

    // Scale the registered phase by 25 x the rate of its plan, two phase bits at a time
    always @(*) begin
        phase_rate_in = rate25_reg[phase_plan_reg*R25_W+:R25_W];
        phase_rate_three = {{2{phase_rate_in[R25_W-1]}}, phase_rate_in} +
                           {phase_rate_in[R25_W-1], phase_rate_in, 1'b0};
        case (phase_reg[1:0])
            2'd0:    phase_rate_low = {(R25_W + 2) {1'b0}};
            2'd1:    phase_rate_low = {{2{phase_rate_in[R25_W-1]}}, phase_rate_in};
            2'd2:    phase_rate_low = {phase_rate_in[R25_W-1], phase_rate_in, 1'b0};
            default: phase_rate_low = phase_rate_three;
        endcase
        case (phase_reg[3:2])
            2'd0:    phase_rate_high = {(R25_W + 2) {1'b0}};
            2'd1:    phase_rate_high = {{2{phase_rate_in[R25_W-1]}}, phase_rate_in};
            2'd2:    phase_rate_high = {phase_rate_in[R25_W-1], phase_rate_in, 1'b0};
            default: phase_rate_high = phase_rate_three;
        endcase
        phase_rate = {{2{phase_rate_low[R25_W+1]}}, phase_rate_low} + {phase_rate_high, 2'b00};
        phase_time = ({{(RUN_W-4){1'b0}}, phase_reg} << 15) +
                     ({{(RUN_W-4){1'b0}}, phase_reg} << 14) +
                     ({{(RUN_W-4){1'b0}}, phase_reg} << 11);
    end

    // Run the residence per cycle until the start leaves, and issue one product per plan
    always @(*) begin
        run_valid_next  = run_valid_reg;
        run_ok_next     = run_ok_reg;
        run_next        = run_reg;
        sent_next       = sent_reg;
        armed_next      = armed_reg;
        issued_next     = issued_reg;
        prod_valid_next = prod_valid_reg;
        rate_next       = rate_reg;
        rate25_next     = rate25_reg;
        acc_next        = acc_reg;
        tag_next        = tag_reg;
        step_due_next   = {PLANS{1'b0}};
        step_owed_next  = {PLANS{1'b0}};
        phase_owed_next = {PLANS{1'b0}};
        req_valid_next  = req_valid_reg && !mul_req_ready;
        req_a_next      = req_a_reg;
        req_b_next      = req_b_reg;
        req_tag_next    = req_tag_reg;
        count_next      = count_reg;

        // Pick the oldest plan that waits, the head first
        for (i = 0; i < PLANS; i = i + 1) begin
            armed[i] = armed_reg[i] || (arm_valid && arm_plan == i[0]);
            rates[i*RW+:RW] = (arm_valid && arm_plan == i[0]) ? arm_rate : rate_reg[i*RW+:RW];
            want[i] = armed[i] && !issued_reg[i] && run_valid_reg[i] && run_ok_reg[i] &&
                      rates[i*RW +: RW] != {RW{1'b0}} && !(open_valid && open_plan == i[0]);
        end
        pick  = want[head_plan] ? head_plan : !head_plan;
        issue = req_free && want[pick];

        for (i = 0; i < PLANS; i = i + 1) begin
            run              = run_reg[i*RUN_W+:RUN_W];
            rate25           = rate25_reg[i*R25_W+:R25_W];

            // The sum takes the step of a cycle in which the run grew one cycle later. This
            // keeps m_phy_tx_ready out of the adder, while the run stops exactly.
            bump[i]          = run_valid_reg[i] && !sent_reg[i];
            grow[i]          = bump[i] && !(sent_valid && head_plan == i[0]);
            phase_add[i]     = phase_valid_reg && phase_plan_reg == i[0];
            step_due_next[i] = grow[i] && !(issue && pick == i[0]);
            if (sent_valid && head_plan == i[0]) begin
                sent_next[i] = 1'b1;
            end

            // Keep product = rate x run as the run advances
            run_moved[i*RUN_W+:RUN_W] = run;
            if (grow[i]) begin
                run_moved[i*RUN_W+:RUN_W] = run + CYCLE;
            end else if (phase_add[i]) begin
                run_moved[i*RUN_W+:RUN_W] = run + phase_time;
            end
            run_next[i*RUN_W+:RUN_W] = run_moved[i*RUN_W+:RUN_W];

            // Add the product as it comes, and owe the step or phase it displaces for a cycle
            hit[i] = mul_rsp_valid && issued_reg[i] && !prod_valid_reg[i] &&
                     mul_rsp_tag == tag_reg[i*TAGW +: TAGW];
            step_owed_next[i] = hit[i] && step_due_reg[i];
            phase_owed_next[i] = hit[i] && phase_add[i];

            // Step the running sum with the run, 16 phase steps per cycle
            acc_step = {SUM_W{1'b0}};
            if (hit[i]) begin
                acc_step = mul_rsp_product[PW-1:LOW_W];
            end else if (step_due_reg[i] && step_owed_reg[i]) begin
                acc_step = {{(SUM_W - R25_W - 5) {rate25[R25_W-1]}}, rate25, 5'd0};
            end else if (step_due_reg[i] || step_owed_reg[i]) begin
                acc_step = {{(SUM_W - R25_W - 4) {rate25[R25_W-1]}}, rate25, 4'd0};
            end else if (phase_add[i] || phase_owed_reg[i]) begin
                acc_step = {{(SUM_W - PHASE_SUM_W) {phase_rate[PHASE_SUM_W-1]}}, phase_rate};
            end
            acc_next[i*SUM_W+:SUM_W] = acc_reg[i*SUM_W+:SUM_W] + acc_step;

            // The request carries the run of the next cycle, so the sum starts from zero.
            // This keeps a rate armed in this cycle out of the adder.
            if (issue && pick == i[0]) begin
                acc_next[i*SUM_W+:SUM_W] = {SUM_W{1'b0}};
            end

            // The operand must fit the multiplier
            if (run_valid_reg[i] && run[RUN_W-1:AW-1] != {(RUN_W - AW + 1) {run[RUN_W-1]}}) begin
                run_ok_next[i] = 1'b0;
            end

            if (issue && pick == i[0]) begin
                issued_next[i]         = 1'b1;
                tag_next[i*TAGW+:TAGW] = {count_reg, i[0]};
            end
            if (hit[i]) begin
                prod_valid_next[i] = 1'b1;
            end
        end

        if (issue) begin
            req_valid_next = 1'b1;
            req_a_next     = run_moved[pick*RUN_W+:AW];
            req_b_next     = rates[pick*RW+:RW];
            req_tag_next   = {count_reg, pick};
            count_next     = count_reg + 1'b1;
        end

        // The first full run value, two cycles after opening
        if (init_valid_reg) begin
            run_valid_next[init_plan_reg]        = 1'b1;
            run_ok_next[init_plan_reg]           = init_ok_reg;
            run_next[init_plan_reg*RUN_W+:RUN_W] = start_run;
        end

        // A new frame clears its plan
        if (open_valid) begin
            run_valid_next[open_plan]   = 1'b0;
            run_ok_next[open_plan]      = 1'b0;
            sent_next[open_plan]        = 1'b0;
            armed_next[open_plan]       = 1'b0;
            issued_next[open_plan]      = 1'b0;
            prod_valid_next[open_plan]  = 1'b0;
            rate_next[open_plan*RW+:RW] = {RW{1'b0}};
        end

        // Arm a plan with its rate, and with 25 x the rate for the phase steps of 2^11
        arm_rate25 = {{5{arm_rate[RW-1]}}, arm_rate} + {{2{arm_rate[RW-1]}}, arm_rate, 3'd0} +
                     {arm_rate[RW-1], arm_rate, 4'd0};
        if (arm_valid) begin
            armed_next[arm_plan]               = 1'b1;
            rate_next[arm_plan*RW+:RW]         = arm_rate;
            rate25_next[arm_plan*R25_W+:R25_W] = arm_rate25;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            init_valid_reg <= 1'b0;
            init_plan_reg  <= 1'b0;
            init_ok_reg    <= 1'b0;
            init_wrap_reg  <= 1'b0;
            run_valid_reg  <= {PLANS{1'b0}};
            run_ok_reg     <= {PLANS{1'b0}};
            sent_reg       <= {PLANS{1'b0}};
            armed_reg      <= {PLANS{1'b0}};
            issued_reg     <= {PLANS{1'b0}};
            prod_valid_reg <= {PLANS{1'b0}};
            step_due_reg   <= {PLANS{1'b0}};
            step_owed_reg  <= {PLANS{1'b0}};
            phase_owed_reg <= {PLANS{1'b0}};
            req_valid_reg  <= 1'b0;
        end else begin
            init_valid_reg <= open_valid;
            init_plan_reg  <= open_plan;
            init_ok_reg    <= open_ok;
            init_wrap_reg  <= open_wrap;
            run_valid_reg  <= run_valid_next;
            run_ok_reg     <= run_ok_next;
            sent_reg       <= sent_next;
            armed_reg      <= armed_next;
            issued_reg     <= issued_next;
            prod_valid_reg <= prod_valid_next;
            step_due_reg   <= step_due_next;
            step_owed_reg  <= step_owed_next;
            phase_owed_reg <= phase_owed_next;
            req_valid_reg  <= req_valid_next;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        init_diff_reg <= open_diff;
        run_reg       <= run_next;
        rate_reg      <= rate_next;
        rate25_reg    <= rate25_next;
        acc_reg       <= acc_next;
        tag_reg       <= tag_next;
        req_a_reg     <= req_a_next;
        req_b_reg     <= req_b_next;
        req_tag_reg   <= req_tag_next;
    end

    // Capture the departure phase, held for a phase that a product displaced
    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            phase_valid_reg <= 1'b0;
            phase_plan_reg  <= 1'b0;
        end else begin
            phase_valid_reg <= phase_valid;
            if (phase_valid) begin
                phase_plan_reg <= head_plan;
            end
        end
    end

    always @(posedge clk) begin
        if (phase_valid) begin
            phase_reg <= phase;
        end
    end

    // The tag count survives a port reset, so a late answer never matches a new request
    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg <= {(TAGW - 1) {1'b0}};
        end else begin
            count_reg <= count_next;
        end
    end

    // Head plan as the calculator sees it, with the product of this cycle in its sum
    wire [   RW-1:0] head_rate = rate_reg[head_plan*RW+:RW];
    wire [RUN_W-1:0] head_run_full = run_reg[head_plan*RUN_W+:RUN_W];

    assign head_run_ok = run_valid_reg[head_plan] && run_ok_reg[head_plan] &&
                         head_run_full[RUN_W-1:AW-1] == {(RUN_W-AW+1){head_run_full[RUN_W-1]}};
    assign head_run = {{(IW - RUN_W) {head_run_full[RUN_W-1]}}, head_run_full};
    assign head_prod_ready = (armed_reg[head_plan] && head_rate == {RW{1'b0}}) ||
                             prod_valid_reg[head_plan] || hit[head_plan];

    // The head has no step, phase or issue left while the calculator reads its sum, so the
    // calculator adds the product of this cycle itself. This keeps the answer out of the plan
    // adders and puts the whole sum in one module for synthesis.
    assign head_prod = (hit[head_plan] && head_rate != {RW{1'b0}}) ?
                       mul_rsp_product[PW-1:LOW_W] : {SUM_W{1'b0}};
    assign head_acc = (head_rate == {RW{1'b0}}) ? {SUM_W{1'b0}} : acc_reg[head_plan*SUM_W+:SUM_W];

endmodule
