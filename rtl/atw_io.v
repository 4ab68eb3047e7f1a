// Atwater-PTP timing I/O

`include "atw_defs.vh"

module atw_io #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4,
    parameter FIFO_DEPTH  = 16
) (
    input wire                   clk,
    input wire                   rst_n,
    // Timing I/O runs through a domain reset, because the domain clock does
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [NUM_DOMAINS-1:0] dom_rst,
    /* verilator lint_on UNUSEDSIGNAL */

    // Register bus
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    // Clocks
    // Event timestamps keep the top 16 fraction bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             `ATW_TIME_W-1:0] local_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,

    // Pins
    input  wire [                       3:0] event_in,
    output wire [                       3:0] periodic_out,
    output wire [             NUM_PORTS-1:0] gate_start,
    output wire [NUM_PORTS*`ATW_PHASE_W-1:0] gate_phase,

    // Divider client
    output wire                        div_req_valid,
    input  wire                        div_req_ready,
    output wire [    `ATW_DIV_N_W-1:0] div_req_num,
    output wire [    `ATW_DIV_D_W-1:0] div_req_den,
    output wire [`ATW_ARITH_TAG_W-1:0] div_req_tag,
    input  wire                        div_rsp_valid,
    // Alignment needs only the remainder, which is below the 34-bit period
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `ATW_DIV_Q_W-1:0] div_rsp_quot,
    input  wire [    `ATW_DIV_D_W-1:0] div_rsp_rem,
    input  wire                        div_rsp_ovf,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`ATW_ARITH_TAG_W-1:0] div_rsp_tag,

    output wire [`ATW_IRQ_W-1:0] irq_event
);

    localparam ND = NUM_DOMAINS;
    localparam NP = NUM_PORTS;
    localparam NOUT = 4;
    localparam NGEN = NOUT + NP;
    localparam GW = $clog2(NGEN);
    localparam TW = `ATW_TIME_W;
    localparam EW = `ATW_EPOCH_W;
    localparam DW = `ATW_REG_DATA_W;
    localparam SECW = `ATW_SEC_W;
    localparam NSW = `ATW_NS_W;
    localparam TAGW = `ATW_ARITH_TAG_W;
    localparam NUMW = `ATW_DIV_N_W;
    localparam EDGE_W = SECW + NSW;
    localparam EVW = 2 + 1 + 2 + EW + `ATW_TS_W;
    localparam LVLW = $clog2(FIFO_DEPTH + 1);

    localparam [31:0] ONE_SECOND_NS = 32'd1000000000;
    localparam [35:0] MARGIN_NS = 36'd8192;

    // Register offsets
    localparam [4:0] G_CFG = 5'h00;
    localparam [4:0] G_BASE_NS = 5'h04;
    localparam [4:0] G_BASE_LO = 5'h08;
    localparam [4:0] G_BASE_HI = 5'h0C;
    localparam [4:0] G_PERIOD_LO = 5'h10;
    localparam [4:0] G_PERIOD_HI = 5'h14;
    localparam [4:0] G_STARTS = 5'h14;
    localparam [4:0] G_WIDTH = 5'h18;
    localparam [4:0] G_STATUS = 5'h1C;
    localparam [9:0] R_EVENT_CFG = 10'h080;
    localparam [9:0] R_EVENT_INFO = 10'h090;
    localparam [9:0] R_EVENT_FRAC = 10'h094;
    localparam [9:0] R_EVENT_NS = 10'h098;
    localparam [9:0] R_EVENT_SEC_LO = 10'h09C;
    localparam [9:0] R_EVENT_SEC_HI = 10'h0A0;
    localparam [9:0] R_EVENT_LEVEL = 10'h0A4;
    localparam [9:0] R_EVENT_DROPS = 10'h0A8;
    localparam [9:0] R_REALIGNS = 10'h0AC;

    // Alignment engine steps
    localparam [3:0] ENG_IDLE = 4'd0;
    localparam [3:0] ENG_DIFF = 4'd1;
    localparam [3:0] ENG_MUL = 4'd2;
    localparam [3:0] ENG_DIV = 4'd3;
    localparam [3:0] ENG_WAIT = 4'd4;
    localparam [3:0] ENG_MARGIN = 4'd5;
    localparam [3:0] ENG_ADD = 4'd6;
    localparam [3:0] ENG_ADD_WAIT = 4'd7;
    localparam [3:0] ENG_FALL = 4'd8;
    localparam [3:0] ENG_FALL_WAIT = 4'd9;
    localparam [3:0] ENG_ARM = 4'd10;
    localparam [3:0] ENG_NUM = 4'd11;
    localparam [3:0] ENG_GAP = 4'd12;

    // Register decode
    wire reg_in_window = ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_IO);
    wire [9:0] reg_offset = reg_addr[9:0];
    wire reg_aligned = (reg_addr[1:0] == 2'd0);
    wire reg_is_out = (reg_offset[9:7] == 3'b000);
    wire reg_is_gate = (reg_offset[9:8] == 2'b01) && ({29'd0, reg_offset[7:5]} < NP);
    wire [GW-1:0] reg_gen    = reg_is_out ? {{(GW-2){1'b0}}, reg_offset[6:5]} :
                                            ({{(GW-3){1'b0}}, reg_offset[7:5]} + NOUT[GW-1:0]);
    wire [4:0] reg_field = reg_offset[4:0];
    wire reg_gen_known = reg_is_out || (reg_is_gate && (reg_field != G_WIDTH));
    wire reg_is_evcfg = (reg_offset[9:4] == R_EVENT_CFG[9:4]);
    wire       reg_other     = (reg_offset == R_EVENT_INFO) || (reg_offset == R_EVENT_FRAC) ||
                               (reg_offset == R_EVENT_NS) || (reg_offset == R_EVENT_SEC_LO) ||
                               (reg_offset == R_EVENT_SEC_HI) || (reg_offset == R_EVENT_LEVEL) ||
                               (reg_offset == R_EVENT_DROPS) || (reg_offset == R_REALIGNS);
    wire       reg_decoded   = reg_valid && reg_in_window && reg_aligned &&
                               (((reg_is_out || reg_is_gate) && reg_gen_known) || reg_is_evcfg || reg_other);
    wire reg_wr = reg_decoded && reg_write;
    wire reg_rd = reg_decoded && !reg_write;

    // Generator buses
    wire [NGEN-1:0] gen_enable;
    wire [NGEN*2-1:0] gen_dom;
    wire [NGEN*SECW-1:0] gen_base_sec;
    wire [NGEN*NSW-1:0] gen_base_ns;
    wire [NGEN*34-1:0] gen_period;
    wire [NGEN*NSW-1:0] gen_width;
    wire [NGEN-1:0] gen_armed;
    wire [NGEN-1:0] gen_stop;
    wire [NGEN-1:0] gen_need;
    wire [NGEN*EDGE_W-1:0] gen_head_time;
    wire [NGEN-1:0] gen_head_rise;
    wire [NGEN-1:0] gen_disarm;
    wire [NGEN-1:0] gen_start;
    // Periodic outputs have no phase output
    /* verilator lint_off UNUSEDSIGNAL */
    wire [NGEN*4-1:0] gen_phase;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [NGEN-1:0] gen_level;
    wire [NGEN*DW-1:0] gen_rdata;
    reg [NGEN-1:0] dirty_reg;
    reg [NGEN-1:0] arm_valid;

    // Alignment engine registers
    reg [3:0] eng_state_reg;
    reg [3:0] eng_state_next;
    reg [GW-1:0] eng_gen_reg;
    reg [GW-1:0] eng_gen_next;
    reg [1:0] eng_dom_reg;
    reg [1:0] eng_dom_next;
    reg [EW-1:0] eng_epoch_reg;
    reg [EW-1:0] eng_epoch_next;
    reg eng_moved_reg;
    reg [SECW-1:0] eng_sec_reg;
    reg [SECW-1:0] eng_sec_next;
    reg [NSW-1:0] eng_ns_reg;
    reg [NSW-1:0] eng_ns_next;
    reg [SECW-1:0] eng_base_sec_reg;
    reg [SECW-1:0] eng_base_sec_next;
    reg [NSW-1:0] eng_base_ns_reg;
    reg [NSW-1:0] eng_base_ns_next;
    reg [33:0] eng_period_reg;
    reg [33:0] eng_period_next;
    reg [SECW:0] eng_dsec_reg;
    reg [SECW:0] eng_dsec_next;
    reg [NSW:0] eng_dns_reg;
    reg [NSW:0] eng_dns_next;
    reg [NUMW-1:0] eng_acc_reg;
    reg [NUMW-1:0] eng_acc_next;
    reg [4:0] eng_bit_reg;
    reg [4:0] eng_bit_next;
    reg [35:0] eng_gap_reg;
    reg [35:0] eng_gap_next;
    reg [31:0] realigns_reg;
    reg eng_arm;
    reg div_valid_reg;

    // Shared edge-time datapath
    wire eng_taken;
    wire edge_valid;
    wire edge_engine;
    wire [GW-1:0] edge_gen;
    wire [EDGE_W-1:0] edge_time;
    wire eng_request = (eng_state_reg == ENG_ADD) || (eng_state_reg == ENG_FALL);
    wire eng_out = ({{(32 - GW) {1'b0}}, eng_gen_reg} < NOUT);
    wire eng_result = edge_valid && edge_engine;

    genvar g;
    integer          pick_index;
    integer          grant_index;

    // Pick the lowest generator that waits for alignment
    reg              pick_valid;
    reg     [GW-1:0] pick_gen;
    always @(*) begin
        pick_valid = 1'b0;
        pick_gen   = {GW{1'b0}};
        for (pick_index = NGEN - 1; pick_index >= 0; pick_index = pick_index - 1) begin
            if (gen_enable[pick_index] && !gen_armed[pick_index]) begin
                pick_valid = 1'b1;
                pick_gen   = pick_index[GW-1:0];
            end
        end
    end

    wire [1:0] pick_dom = gen_dom[pick_gen*2+:2];
    wire [SECW-1:0] pick_sec = dom_time[pick_dom*TW+`ATW_FRAC_W+NSW+:SECW];
    wire [NSW-1:0] pick_ns = dom_time[pick_dom*TW+`ATW_FRAC_W+:NSW];
    wire [EW-1:0] eng_epoch_now = dom_step_epoch[eng_dom_reg*EW+:EW];
    wire [SECW:0] dsec_now = {1'b0, eng_sec_reg} - {1'b0, eng_base_sec_reg};
    wire [NSW:0] dns_now = {1'b0, eng_ns_reg} - {1'b0, eng_base_ns_reg};
    wire base_ahead = dsec_now[SECW] || ((dsec_now == {(SECW + 1) {1'b0}}) && dns_now[NSW]);

    // A base less than the margin ahead is treated as passed, so every
    // first start but a base well ahead is at least 8192 ns after the time
    // taken. Its distance is below two seconds when it is that close.
    wire dsec_zero = (dsec_now == {(SECW + 1) {1'b0}});
    wire dsec_minus = (dsec_now == {(SECW + 1) {1'b1}});
    wire [31:0] dns_signed = {{(32 - NSW - 1) {dns_now[NSW]}}, dns_now};
    wire [31:0] ahead_ns = dsec_zero ? (32'd0 - dns_signed) : (ONE_SECOND_NS - dns_signed);
    wire base_close = (dsec_zero || dsec_minus) && (ahead_ns < MARGIN_NS[31:0]);
    wire [NUMW-1:0] dsec_wide = {{(NUMW - SECW - 1) {1'b0}}, eng_dsec_reg};
    wire [NUMW-1:0] dns_wide = {{(NUMW - NSW - 1) {eng_dns_reg[NSW]}}, eng_dns_reg};
    wire [NUMW-1:0] acc_doubled = {eng_acc_reg[NUMW-2:0], 1'b0};

    // Keep a step seen during the alignment, so that sixteen steps cannot
    // bring the epoch back before the arm
    wire eng_moved_next = (eng_state_reg != ENG_IDLE) &&
                          (eng_moved_reg || (eng_epoch_now != eng_epoch_reg));

    wire arm_allowed = !dirty_reg[eng_gen_reg] && gen_enable[eng_gen_reg] && !eng_moved_reg &&
                       (eng_epoch_now == eng_epoch_reg);

    // Run one alignment at a time
    always @(*) begin
        eng_state_next    = eng_state_reg;
        eng_gen_next      = eng_gen_reg;
        eng_dom_next      = eng_dom_reg;
        eng_epoch_next    = eng_epoch_reg;
        eng_sec_next      = eng_sec_reg;
        eng_ns_next       = eng_ns_reg;
        eng_base_sec_next = eng_base_sec_reg;
        eng_base_ns_next  = eng_base_ns_reg;
        eng_period_next   = eng_period_reg;
        eng_dsec_next     = eng_dsec_reg;
        eng_dns_next      = eng_dns_reg;
        eng_acc_next      = eng_acc_reg;
        eng_bit_next      = eng_bit_reg;
        eng_gap_next      = eng_gap_reg;
        eng_arm           = 1'b0;

        case (eng_state_reg)
            ENG_IDLE: begin
                if (pick_valid) begin
                    eng_gen_next      = pick_gen;
                    eng_dom_next      = pick_dom;
                    eng_epoch_next    = dom_step_epoch[pick_dom*EW+:EW];
                    eng_sec_next      = pick_sec;
                    eng_ns_next       = pick_ns;
                    eng_base_sec_next = gen_base_sec[pick_gen*SECW+:SECW];
                    eng_base_ns_next  = gen_base_ns[pick_gen*NSW+:NSW];
                    eng_period_next   = gen_period[pick_gen*34+:34];
                    eng_state_next    = ENG_DIFF;
                end
            end

            // A base still ahead is the next start
            ENG_DIFF: begin
                eng_dsec_next = dsec_now;
                eng_dns_next  = dns_now;
                eng_acc_next  = {NUMW{1'b0}};
                eng_bit_next  = 5'd29;
                if (base_ahead && !base_close) begin
                    eng_sec_next   = eng_base_sec_reg;
                    eng_ns_next    = eng_base_ns_reg;
                    eng_state_next = eng_out ? ENG_FALL : ENG_ARM;
                end else if (base_ahead) begin
                    eng_gap_next   = {4'd0, ahead_ns};
                    eng_state_next = ENG_MARGIN;
                end else begin
                    eng_state_next = ENG_MUL;
                end
            end

            // Multiply the seconds by 10^9, one bit of the constant per cycle
            ENG_MUL: begin
                eng_acc_next = acc_doubled + (ONE_SECOND_NS[eng_bit_reg] ? dsec_wide : {NUMW{1'b0}});
                eng_bit_next = eng_bit_reg - 5'd1;
                if (eng_bit_reg == 5'd0) begin
                    eng_state_next = ENG_NUM;
                end
            end

            // Add the nanoseconds once the product is complete
            ENG_NUM: begin
                eng_acc_next   = eng_acc_reg + dns_wide;
                eng_state_next = ENG_DIV;
            end

            ENG_DIV: begin
                if (div_req_ready) begin
                    eng_state_next = ENG_WAIT;
                end
            end

            ENG_WAIT: begin
                if (div_rsp_valid && (div_rsp_tag == {{(TAGW - GW) {1'b0}}, eng_gen_reg})) begin
                    eng_gap_next   = {2'b00, div_rsp_rem[33:0]};
                    eng_state_next = ENG_GAP;
                end
            end

            // Take the remainder from its register, so no input feeds the subtraction
            ENG_GAP: begin
                eng_gap_next   = (eng_gap_reg[33:0] == 34'd0) ? {2'b00, eng_period_reg} :
                                 ({2'b00, eng_period_reg} - eng_gap_reg);
                eng_state_next = ENG_MARGIN;
            end

            // Keep the first start clear of the time spent here
            ENG_MARGIN: begin
                if (eng_gap_reg < MARGIN_NS) begin
                    eng_gap_next = eng_gap_reg + {2'b00, eng_period_reg};
                end else begin
                    eng_state_next = ENG_ADD;
                end
            end

            // Add the gap to the time taken in the shared datapath
            ENG_ADD: begin
                if (eng_taken) begin
                    eng_state_next = ENG_ADD_WAIT;
                end
            end

            ENG_ADD_WAIT: begin
                if (eng_result) begin
                    eng_sec_next   = edge_time[EDGE_W-1:NSW];
                    eng_ns_next    = edge_time[NSW-1:0];
                    eng_state_next = eng_out ? ENG_FALL : ENG_ARM;
                end
            end

            // A periodic output arms with the fall of its first pulse
            ENG_FALL: begin
                if (eng_taken) begin
                    eng_state_next = ENG_FALL_WAIT;
                end
            end

            // Arm unless the clock stepped or the setting changed meanwhile
            ENG_FALL_WAIT: begin
                if (eng_result) begin
                    eng_arm        = arm_allowed;
                    eng_state_next = ENG_IDLE;
                end
            end

            ENG_ARM: begin
                eng_arm        = arm_allowed;
                eng_state_next = ENG_IDLE;
            end

            default: begin
                eng_state_next = ENG_IDLE;
            end
        endcase
    end

    assign div_req_valid = div_valid_reg;
    assign div_req_num   = eng_acc_reg;
    assign div_req_den   = {{(`ATW_DIV_D_W - 34) {1'b0}}, eng_period_reg};
    assign div_req_tag   = {{(TAGW - GW) {1'b0}}, eng_gen_reg};

    always @(*) begin
        arm_valid              = {NGEN{1'b0}};
        arm_valid[eng_gen_reg] = eng_arm;
    end

    // Track settings written while an alignment runs
    wire [NGEN-1:0] pick_onehot = {{(NGEN - 1) {1'b0}}, 1'b1} << pick_gen;
    wire pick_take = (eng_state_reg == ENG_IDLE) && pick_valid;
    wire [NGEN-1:0] dirty_next = gen_disarm | (dirty_reg & ~(pick_onehot &{NGEN{pick_take}}));
    wire [31:0] realigns_next = count_step(
        realigns_reg, reg_wr && (reg_offset == R_REALIGNS), eng_arm
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            eng_state_reg <= ENG_IDLE;
            eng_gen_reg   <= {GW{1'b0}};
            eng_dom_reg   <= 2'd0;
            eng_epoch_reg <= {EW{1'b0}};
            eng_moved_reg <= 1'b0;
            dirty_reg     <= {NGEN{1'b0}};
            realigns_reg  <= 32'd0;
            div_valid_reg <= 1'b0;
        end else begin
            eng_state_reg <= eng_state_next;
            eng_gen_reg   <= eng_gen_next;
            eng_dom_reg   <= eng_dom_next;
            eng_epoch_reg <= eng_epoch_next;
            dirty_reg     <= dirty_next;
            realigns_reg  <= realigns_next;
            eng_moved_reg <= eng_moved_next;
            div_valid_reg <= (eng_state_next == ENG_DIV);
        end
    end

    always @(posedge clk) begin
        eng_sec_reg      <= eng_sec_next;
        eng_ns_reg       <= eng_ns_next;
        eng_base_sec_reg <= eng_base_sec_next;
        eng_base_ns_reg  <= eng_base_ns_next;
        eng_period_reg   <= eng_period_next;
        eng_dsec_reg     <= eng_dsec_next;
        eng_dns_reg      <= eng_dns_next;
        eng_acc_reg      <= eng_acc_next;
        eng_bit_reg      <= eng_bit_next;
        eng_gap_reg      <= eng_gap_next;
    end

    // Phase reference of each domain, T + 25 ns in 2^-5 ns rounded up,
    // modulo 512 ns
    wire [ND*14-1:0] phase_base;
    wire [ NGEN-1:0] gen_near;
    wire             edge_close;

    generate
        for (g = 0; g < ND; g = g + 1) begin : g_phase
            wire [            8:0] ns_low = dom_time[g*TW+`ATW_FRAC_W+:9];
            wire [`ATW_FRAC_W-1:0] frac = dom_time[g*TW+:`ATW_FRAC_W];
            reg  [           13:0] base_reg;

            always @(posedge clk) begin
                base_reg <= {ns_low + 9'd25, frac[31:27]} + {13'd0, (frac[26:0] != 27'd0)};
            end

            assign phase_base[g*14+:14] = base_reg;
        end
    endgenerate

    atw_io_edge #(
        .NUM_GEN    (NGEN),
        .NUM_OUT    (NOUT),
        .NUM_DOMAINS(ND)
    ) u_edge (
        .clk          (clk),
        .rst_n        (rst_n),
        .dom_time     (dom_time),
        .gen_need     (gen_need),
        .gen_stop     (gen_stop),
        .gen_head_time(gen_head_time),
        .gen_head_rise(gen_head_rise),
        .gen_period   (gen_period),
        .gen_width    (gen_width),
        .gen_dom      (gen_dom),
        .eng_request  (eng_request),
        .eng_gen      (eng_gen_reg),
        .eng_time     ({eng_sec_reg, eng_ns_reg}),
        .eng_add_width(eng_state_reg == ENG_FALL),
        .eng_gap      (eng_gap_reg),
        .eng_taken    (eng_taken),
        .result_valid (edge_valid),
        .result_engine(edge_engine),
        .result_gen   (edge_gen),
        .result_time  (edge_time),
        .result_close (edge_close),
        .near_valid   (gen_near)
    );

    // Generators: periodic outputs first, then one gate per port
    generate
        for (g = 0; g < NGEN; g = g + 1) begin : g_gen
            localparam IS_OUT = (g < NOUT) ? 1 : 0;

            wire reg_here = reg_decoded && (reg_is_out || reg_is_gate) && (reg_gen == g);
            wire wr_here = reg_here && reg_write;
            reg enable_reg;
            reg [1:0] dom_reg;
            reg [SECW-1:0] base_sec_reg;
            reg [NSW-1:0] base_ns_reg;
            reg [33:0] period_reg;
            reg [NSW-1:0] width_reg;
            reg [31:0] starts_reg;
            reg [DW-1:0] read_value;
            wire [31:0] starts_next = count_step(
                starts_reg, wr_here && (reg_field == G_STARTS) && (IS_OUT == 0), gen_start[g]
            );

            always @(posedge clk) begin
                if (!rst_n) begin
                    enable_reg   <= 1'b0;
                    dom_reg      <= 2'd0;
                    base_sec_reg <= {SECW{1'b0}};
                    base_ns_reg  <= {NSW{1'b0}};
                    period_reg   <= {2'b00, ONE_SECOND_NS};
                    width_reg    <= 30'd100000000;
                    starts_reg   <= 32'd0;
                end else begin
                    if (wr_here) begin
                        case (reg_field)
                            G_CFG: begin
                                enable_reg <= reg_wdata[0];
                                dom_reg    <= reg_wdata[2:1];
                            end
                            G_BASE_NS: base_ns_reg <= reg_wdata[NSW-1:0];
                            G_BASE_LO: base_sec_reg[31:0] <= reg_wdata;
                            G_BASE_HI: base_sec_reg[47:32] <= reg_wdata[15:0];
                            G_PERIOD_LO: period_reg[31:0] <= reg_wdata;
                            G_PERIOD_HI:
                            period_reg[33:32] <= (IS_OUT != 0) ? reg_wdata[1:0] : 2'b00;
                            G_WIDTH: width_reg <= reg_wdata[NSW-1:0];
                            default: begin
                            end
                        endcase
                    end
                    starts_reg <= starts_next;
                end
            end

            // Writing any setting restarts the generator
            assign gen_disarm[g] = wr_here && (reg_field != G_STATUS) &&
                                   !((IS_OUT == 0) && (reg_field == G_STARTS));

            wire dom_ok = ({30'd0, dom_reg} < ND);
            assign gen_enable[g]              = enable_reg && dom_ok && (period_reg >= 34'd1000);
            assign gen_dom[g*2+:2]            = dom_reg;
            assign gen_base_sec[g*SECW+:SECW] = base_sec_reg;
            assign gen_base_ns[g*NSW+:NSW]    = base_ns_reg;
            assign gen_period[g*34+:34]       = period_reg;
            assign gen_width[g*NSW+:NSW]      = width_reg;

            atw_io_gen #(
                .PULSE(IS_OUT)
            ) u_gen (
                .clk       (clk),
                .rst_n     (rst_n),
                .enable    (gen_enable[g]),
                .disarm    (gen_disarm[g]),
                .epoch_now (dom_step_epoch[dom_reg*EW+:EW]),
                .phase_base(phase_base[dom_reg*14+:14]),
                .near_valid(gen_near[g]),
                .arm_valid (arm_valid[g]),
                .arm_start ({eng_sec_reg, eng_ns_reg}),
                .arm_fall  (edge_time),
                .arm_epoch (eng_epoch_reg),
                .edge_valid(edge_valid && !edge_engine && (edge_gen == g)),
                .edge_time (edge_time),
                .edge_close(edge_close),
                .armed     (gen_armed[g]),
                .stop      (gen_stop[g]),
                .need      (gen_need[g]),
                .head_time (gen_head_time[g*EDGE_W+:EDGE_W]),
                .head_rise (gen_head_rise[g]),
                .start     (gen_start[g]),
                .phase     (gen_phase[g*4+:4]),
                .level     (gen_level[g])
            );

            // Read mux, outputs show their period and width, gates their start count
            always @(*) begin
                case (reg_field)
                    G_CFG: read_value = {29'd0, dom_reg, enable_reg};
                    G_BASE_NS: read_value = {2'd0, base_ns_reg};
                    G_BASE_LO: read_value = base_sec_reg[31:0];
                    G_BASE_HI: read_value = {16'd0, base_sec_reg[47:32]};
                    G_PERIOD_LO: read_value = period_reg[31:0];
                    G_PERIOD_HI:
                    read_value = (IS_OUT != 0) ? {30'd0, period_reg[33:32]} : starts_reg;
                    G_WIDTH: read_value = (IS_OUT != 0) ? {2'd0, width_reg} : 32'd0;
                    default: read_value = {30'd0, gen_level[g], gen_armed[g]};
                endcase
            end
            assign gen_rdata[g*DW+:DW] = read_value;
        end
    endgenerate

    assign periodic_out = gen_level[NOUT-1:0];
    assign gate_start   = gen_start[NGEN-1:NOUT];
    assign gate_phase   = gen_phase[NGEN*4-1:NOUT*4];

    // Event inputs
    wire [          3:0] event_sync;
    reg  [          3:0] event_pending_reg;
    wire [    4*EVW-1:0] event_data_bus;
    reg  [         31:0] event_drops_reg;
    wire [      EVW-1:0] fifo_out;
    wire                 fifo_out_valid;
    wire                 fifo_in_ready;
    wire [     LVLW-1:0] fifo_level;
    reg                  fifo_push;
    reg  [      EVW-1:0] fifo_in;
    reg  [          3:0] push_grant;
    reg  [          3:0] event_commit;
    reg  [          3:0] event_lost;
    reg  [`ATW_TS_W-1:0] event_latch_reg;
    reg                  event_latch_valid_reg;
    wire [`ATW_TS_W-1:0] event_latch;
    reg                  irq_event_in_reg;
    wire [     4*32-1:0] event_cfg_bus;

    atw_cdc_sync #(
        .WIDTH (4),
        .STAGES(2)
    ) u_event_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (event_in),
        .q    (event_sync)
    );

    generate
        for (g = 0; g < 4; g = g + 1) begin : g_event
            localparam [1:0] INDEX = g;

            reg [31:0] cfg_reg;
            reg [15:0] count_reg;
            reg [EVW-1:0] held_reg;
            reg level_reg;

            wire [1:0] dom = cfg_reg[2:1];
            wire use_local = cfg_reg[3];
            wire [15:0] filter = cfg_reg[31:16];
            wire [`ATW_TS_W-1:0] source_ts = use_local ? local_time[TW-1:TW-`ATW_TS_W] :
                                             dom_time[dom*TW + TW - `ATW_TS_W +: `ATW_TS_W];
            wire [EW-1:0] epoch = use_local ? {EW{1'b0}} : dom_step_epoch[dom*EW+:EW];
            wire [EVW-1:0] stamp = {INDEX, use_local, dom, epoch, source_ts};
            wire change = (event_sync[g] != level_reg);
            wire settle = change && (count_reg >= filter);

            always @(posedge clk) begin
                if (!rst_n) begin
                    cfg_reg   <= 32'd0;
                    count_reg <= 16'd0;
                    level_reg <= 1'b0;
                end else begin
                    if (reg_wr && (reg_offset == R_EVENT_CFG + 4 * g)) begin
                        cfg_reg <= reg_wdata;
                    end

                    // Filter the input, timing the edge at its first cycle
                    if (!change) begin
                        count_reg <= 16'd0;
                    end else if (settle) begin
                        count_reg <= 16'd0;
                        level_reg <= event_sync[g];
                    end else begin
                        count_reg <= count_reg + 16'd1;
                    end
                end
            end

            always @(posedge clk) begin
                if (change && (count_reg == 16'd0)) begin
                    held_reg <= stamp;
                end
            end

            always @(*) begin
                event_commit[g] = settle && event_sync[g] && cfg_reg[0] &&
                                  (use_local || ({30'd0, dom} < ND));
            end

            wire [EVW-1:0] commit_data = (count_reg == 16'd0) ? stamp : held_reg;
            reg  [EVW-1:0] data_reg;

            always @(posedge clk) begin
                if (event_commit[g]) begin
                    data_reg <= commit_data;
                end
            end

            assign event_data_bus[g*EVW+:EVW] = data_reg;

            assign event_cfg_bus[g*32+:32]    = cfg_reg;
        end
    endgenerate

    // Push one pending event per cycle, lowest input first
    always @(*) begin
        push_grant = 4'd0;
        fifo_in    = event_data_bus[0+:EVW];
        for (grant_index = 3; grant_index >= 0; grant_index = grant_index - 1) begin
            if (event_pending_reg[grant_index]) begin
                push_grant = 4'd1 << grant_index;
                fifo_in    = event_data_bus[grant_index*EVW+:EVW];
            end
        end
        fifo_push = |push_grant && fifo_in_ready;
        event_lost = (push_grant & {4{!fifo_in_ready}}) | (event_commit & event_pending_reg & ~push_grant);
    end

    wire event_pop = reg_rd && (reg_offset == R_EVENT_INFO) && fifo_out_valid;
    wire [2:0]  lost_count = {2'b00, event_lost[0]} + {2'b00, event_lost[1]} +
                             {2'b00, event_lost[2]} + {2'b00, event_lost[3]};
    wire [31:0] event_drops_next = count_add(
        event_drops_reg, reg_wr && (reg_offset == R_EVENT_DROPS), lost_count
    );

    atw_fifo #(
        .WIDTH(EVW),
        .DEPTH(FIFO_DEPTH)
    ) u_event_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (1'b0),
        .s_valid(fifo_push),
        .s_ready(fifo_in_ready),
        .s_data (fifo_in),
        .m_valid(fifo_out_valid),
        .m_ready(event_pop),
        .m_data (fifo_out),
        .level  (fifo_level)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            event_pending_reg <= 4'd0;
            event_drops_reg   <= 32'd0;
            irq_event_in_reg  <= 1'b0;
        end else begin
            event_pending_reg <= (event_pending_reg & ~push_grant) | event_commit;
            irq_event_in_reg  <= fifo_push;
            event_drops_reg   <= event_drops_next;
        end
    end

    // Mark the latch filled at the first pop
    always @(posedge clk) begin
        if (!rst_n) begin
            event_latch_valid_reg <= 1'b0;
        end else if (event_pop) begin
            event_latch_valid_reg <= 1'b1;
        end
    end

    // Reading EVENT_INFO pops the head and latches the other words
    always @(posedge clk) begin
        if (event_pop) begin
            event_latch_reg <= fifo_out[`ATW_TS_W-1:0];
        end
    end

    // Read the latched words as zero until the first pop
    assign event_latch = event_latch_valid_reg ? event_latch_reg : {`ATW_TS_W{1'b0}};

    // Saturating counters with clear on write
    function [31:0] count_step;
        input [31:0] value;
        input clear;
        input increment;
        begin
            count_step = count_add(value, clear, {2'b00, increment});
        end
    endfunction

    function [31:0] count_add;
        input [31:0] value;
        input clear;
        input [2:0] amount;
        begin
            if (clear) begin
                count_add = {29'd0, amount};
            end else if (value > 32'hFFFF_FFFF - {29'd0, amount}) begin
                count_add = 32'hFFFF_FFFF;
            end else begin
                count_add = value + {29'd0, amount};
            end
        end
    endfunction

    // Read mux
    reg [DW-1:0] rdata_reg;
    reg [DW-1:0] rdata_next;
    reg          hit_reg;

    always @(*) begin
        rdata_next = {DW{1'b0}};
        if (reg_rd) begin
            if (reg_is_out || reg_is_gate) begin
                rdata_next = gen_rdata[reg_gen*DW+:DW];
            end else if (reg_is_evcfg) begin
                rdata_next = event_cfg_bus[reg_offset[3:2]*32+:32];
            end else begin
                case (reg_offset)
                    R_EVENT_INFO:
                    rdata_next = fifo_out_valid ? {
                        19'd0,
                        fifo_out[EVW-1-:2],
                        fifo_out[EVW-3],
                        fifo_out[EVW-4-:2],
                        fifo_out[EVW-6-:EW],
                        3'd0,
                        1'b1
                    } : {DW{1'b0}};
                    R_EVENT_FRAC: rdata_next = {16'd0, event_latch[15:0]};
                    R_EVENT_NS: rdata_next = {2'd0, event_latch[16+:NSW]};
                    R_EVENT_SEC_LO: rdata_next = event_latch[16+NSW+:32];
                    R_EVENT_SEC_HI: rdata_next = {16'd0, event_latch[48+NSW+:16]};
                    R_EVENT_LEVEL: rdata_next = {{(DW - LVLW) {1'b0}}, fifo_level};
                    R_EVENT_DROPS: rdata_next = event_drops_reg;
                    default: rdata_next = realigns_reg;
                endcase
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rdata_reg <= {DW{1'b0}};
            hit_reg   <= 1'b0;
        end else begin
            rdata_reg <= rdata_next;
            hit_reg   <= reg_decoded;
        end
    end

    assign reg_rdata = rdata_reg;
    assign reg_hit   = hit_reg;
    assign irq_event = {{(`ATW_IRQ_W - 1) {1'b0}}, irq_event_in_reg} << `ATW_IRQ_EVENT_IN;

endmodule
