// Atwater-PTP peer delay engine

`include "atw_defs.vh"

module atw_pdelay #(
    parameter NUM_PORTS = 4
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire [NUM_PORTS-1:0]                  port_rst,
    input  wire [NUM_PORTS*`ATW_EPOCH_W-1:0]     port_epoch,

    input  wire                                  reg_valid,
    input  wire                                  reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0]            reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0]            reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0]            reg_rdata,
    output wire                                  reg_hit,
    input  wire [`ATW_CLKID_W-1:0]               cfg_clock_id,

    input  wire [NUM_PORTS-1:0]                  desc_valid,
    input  wire [NUM_PORTS*`ATW_DESC_W-1:0]      desc_data,
    output wire [NUM_PORTS-1:0]                  desc_ready,
    input  wire [NUM_PORTS-1:0]                  rec_valid,
    input  wire [NUM_PORTS*`ATW_REC_W-1:0]       rec_data,
    output wire [NUM_PORTS-1:0]                  rec_ready,

    output wire [NUM_PORTS-1:0]                  resp_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0]     resp_data,
    input  wire [NUM_PORTS-1:0]                  resp_ready,
    output wire [NUM_PORTS-1:0]                  rfu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0]     rfu_data,
    input  wire [NUM_PORTS-1:0]                  rfu_ready,
    output wire [NUM_PORTS-1:0]                  req_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0]     req_data,
    input  wire [NUM_PORTS-1:0]                  req_ready,

    output wire                                  mul_req_valid,
    input  wire                                  mul_req_ready,
    output wire [`ATW_MUL_A_W-1:0]               mul_req_a,
    output wire [`ATW_MUL_B_W-1:0]               mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0]           mul_req_tag,
    input  wire                                  mul_rsp_valid,
    input  wire [`ATW_MUL_P_W-1:0]               mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0]           mul_rsp_tag,
    output wire                                  div_req_valid,
    input  wire                                  div_req_ready,
    output wire [`ATW_DIV_N_W-1:0]               div_req_num,
    output wire [`ATW_DIV_D_W-1:0]               div_req_den,
    output wire [`ATW_ARITH_TAG_W-1:0]           div_req_tag,
    input  wire                                  div_rsp_valid,
    input  wire [`ATW_DIV_Q_W-1:0]               div_rsp_quot,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ATW_DIV_D_W-1:0]               div_rsp_rem,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                  div_rsp_ovf,
    input  wire [`ATW_ARITH_TAG_W-1:0]           div_rsp_tag,

    output wire [NUM_PORTS*`ATW_IVL_W-1:0]       link_delay,
    output wire [NUM_PORTS*`ATW_RATE_W-1:0]      nrr,
    output reg  [NUM_PORTS-1:0]                  as_capable,
    output reg  [`ATW_IRQ_W-1:0]                 irq_event
);

    `include "atw_time_fn.vh"

    localparam NP    = NUM_PORTS;
    localparam PW    = `ATW_PORT_W;
    localparam EW    = `ATW_EPOCH_W;
    localparam DW    = `ATW_DESC_W;
    localparam RW    = `ATW_REC_W;
    localparam QW    = `ATW_TXREQ_W;
    localparam TW    = `ATW_TS_W;
    localparam WW    = `ATW_WTS_W;
    localparam IW    = `ATW_IVL_W;
    localparam CW    = 48;
    localparam ARB_W = (NP > 1) ? $clog2(NP) : 1;

    // Sequencer states
    localparam [3:0] S_IDLE      = 4'd0;
    localparam [3:0] S_DESC      = 4'd1;
    localparam [3:0] S_PARTS     = 4'd2;
    localparam [3:0] S_IVL       = 4'd3;
    localparam [3:0] S_MUL_REQ   = 4'd4;
    localparam [3:0] S_MUL_WAIT  = 4'd5;
    localparam [3:0] S_MEAN      = 4'd6;
    localparam [3:0] S_GATE      = 4'd7;
    localparam [3:0] S_NRR_PARTS = 4'd8;
    localparam [3:0] S_NRR_IVL   = 4'd9;
    localparam [3:0] S_DIV_REQ   = 4'd10;
    localparam [3:0] S_CHECK     = 4'd11;
    localparam [3:0] S_COMPARE   = 4'd12;

    // Counters per port
    localparam NUM_CNT          = 10;
    localparam CNT_TX_REQ       = 0;
    localparam CNT_RX_RESP      = 1;
    localparam CNT_RX_RESP_FU   = 2;
    localparam CNT_LOST         = 3;
    localparam CNT_MULTI_RESP   = 4;
    localparam CNT_RX_REQ       = 5;
    localparam CNT_TX_RESP      = 6;
    localparam CNT_OUTLIER      = 7;
    localparam CNT_REC_MISMATCH = 8;
    localparam CNT_REQ_REPEAT   = 9;


    // Free-running cycle counter for every deadline
    reg  [31:0] now_reg;

    // Configuration
    wire        cfg_enable_reg;
    wire [31:0] cfg_interval_reg;
    wire [7:0]  cfg_log_interval_reg;
    wire [31:0] cfg_timeout_reg;
    wire [7:0]  cfg_nrr_window_reg;
    wire [7:0]  cfg_allowed_lost_reg;
    wire [7:0]  cfg_multi_limit_reg;
    wire [31:0] cfg_pause_reg;
    wire [31:0] cfg_delay_thresh_reg;
    wire [31:0] cfg_gate_reg;
    wire [7:0]  cfg_gate_limit_reg;
    wire        interval_write;

    // Initiator exchange per port
    reg  [NP-1:0]   ex_open;
    reg  [NP-1:0]   ex_done;
    reg  [NP-1:0]   ex_have_t1;
    reg  [NP-1:0]   ex_have_resp;
    reg  [NP-1:0]   ex_have_fu;
    reg  [NP-1:0]   ex_two_step;
    reg  [15:0]     ex_seq      [0:NP-1];
    reg  [3:0]      ex_slot     [0:NP-1];
    reg  [TW-1:0]   ex_t1       [0:NP-1];
    reg  [TW-1:0]   ex_t4       [0:NP-1];
    reg  [WW-1:0]   ex_t2       [0:NP-1];
    reg  [CW-1:0]   ex_t2_corr  [0:NP-1];
    reg  [WW-1:0]   ex_t3       [0:NP-1];
    reg  [CW-1:0]   ex_t3_corr  [0:NP-1];
    reg  [`ATW_PORTID_W-1:0] ex_resp_id [0:NP-1];

    // Rate ratio reference exchange per port
    reg  [NP-1:0]   ref_valid;
    reg  [7:0]      ref_count   [0:NP-1];
    reg  [WW-1:0]   ref_t3      [0:NP-1];
    reg  [CW-1:0]   ref_t3_corr [0:NP-1];
    reg  [TW-1:0]   ref_t4      [0:NP-1];

    // Published results and health per port
    reg  [NP-1:0]   delay_valid;
    reg  [NP-1:0]   nrr_valid;
    reg  [IW-1:0]   delay_value [0:NP-1];
    reg  [`ATW_RATE_W-1:0] nrr_value [0:NP-1];
    reg  [7:0]      lost_count  [0:NP-1];
    reg  [7:0]      multi_count [0:NP-1];
    reg  [7:0]      gate_count  [0:NP-1];
    reg  [NP-1:0]   multi_block;
    reg  [NP-1:0]   paused;
    reg  [NP-1:0]   as_capable_next;

    // Deadlines per port
    reg  [31:0]     req_at      [0:NP-1];
    reg  [31:0]     timeout_at  [0:NP-1];
    reg  [31:0]     pause_at    [0:NP-1];

    // Responder per port
    reg  [NP-1:0]   rsp_wait;
    reg  [NP-1:0]   rsp_answered;
    reg  [15:0]     rsp_seq     [0:NP-1];
    reg  [3:0]      rsp_slot    [0:NP-1];
    reg  [`ATW_PORTID_W-1:0] rsp_req_id [0:NP-1];

    // TX request outputs per port
    reg  [NP-1:0]   req_valid_reg;
    reg  [QW-1:0]   req_data_reg  [0:NP-1];
    reg  [NP-1:0]   resp_valid_reg;
    reg  [QW-1:0]   resp_data_reg [0:NP-1];
    reg  [NP-1:0]   rfu_valid_reg;
    reg  [QW-1:0]   rfu_data_reg  [0:NP-1];

    // Counter events and status for the registers
    reg  [NP*NUM_CNT-1:0] count_inc;
    reg  [NP*32-1:0]      port_status;
    wire [NP*`ATW_RATE_W-1:0] nrr_flat;

    // Sequencer
    reg  [3:0]      state_reg;
    reg  [ARB_W-1:0] job_port_reg;
    reg  [PW-1:0]   job_port_wide;
    reg  [EW-1:0]   job_epoch_reg;
    // Synthesis trims the descriptor and record fields this engine ignores
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [DW-1:0]   job_desc_reg;
    reg  [`ATW_PARTS_W-1:0] parts_a_reg;
    reg  [`ATW_PARTS_W-1:0] parts_b_reg;
    reg  signed [IW-1:0] ivl_a_reg;
    reg  signed [IW-1:0] ivl_b_reg;
    reg  signed [IW-1:0] mean_reg;
    reg  [`ATW_MUL_P_W-1:0] product_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    // Multiplier and divider requests
    reg                         mul_valid_reg;
    reg  [`ATW_MUL_A_W-1:0]     mul_a_reg;
    reg  [`ATW_MUL_B_W-1:0]     mul_b_reg;
    reg  [`ATW_ARITH_TAG_W-1:0] mul_tag_reg;
    reg                         div_valid_reg;
    reg                         div_busy_reg;
    reg  [`ATW_DIV_N_W-1:0]     div_num_reg;
    reg  [`ATW_DIV_D_W-1:0]     div_den_reg;
    reg  [`ATW_ARITH_TAG_W-1:0] div_tag_reg;
    wire [ARB_W-1:0]            div_port;
    reg  [NP-1:0]               div_pend;
    reg  [`ATW_DIV_N_W-1:0]     div_pend_num [0:NP-1];
    reg  [`ATW_DIV_D_W-1:0]     div_pend_den [0:NP-1];
    reg                         div_pend_any;
    reg  [ARB_W-1:0]            div_pick;
    reg  [PW-1:0]               div_pick_wide;

    // Arbiters
    wire [NP-1:0]    rec_grant;
    wire [ARB_W-1:0] rec_grant_index;
    wire             rec_grant_valid;
    wire [NP-1:0]    desc_grant;
    wire [ARB_W-1:0] desc_grant_index;
    wire             desc_grant_valid;
    wire             rec_take;
    wire             desc_take;

    // Timer scan
    reg  [NP-1:0]    timeout_due;
    reg  [NP-1:0]    pause_due;
    reg  [NP-1:0]    req_due;
    reg              timer_any;
    reg  [ARB_W-1:0] timer_port;

    // Record decode
    /* verilator lint_off UNUSEDSIGNAL */
    wire [RW-1:0]              rec_word;
    wire [TW-1:0]              rec_ts;
    wire [`ATW_HANDLE_W-1:0]   rec_handle;
    wire [ARB_W-1:0]           rec_port;
    wire                       rec_live;
    wire                       rec_is_req;
    wire                       rec_is_resp;
    wire                       rec_req_match;
    wire                       rec_resp_match;

    // Descriptor fields of the current job
    wire [3:0]                 job_type;
    wire [15:0]                job_seq;
    wire [15:0]                job_flags;
    wire [63:0]                job_corr;
    wire [`ATW_PORTID_W-1:0]   job_src_id;
    wire [TW-1:0]              job_ts;
    wire [EW-1:0]              job_desc_epoch;
    wire [`ATW_BODY_W-1:0]     job_body;
    wire [WW-1:0]              job_body_ts;
    wire [`ATW_PORTID_W-1:0]   job_body_id;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`ATW_PORTID_W-1:0]   own_id;
    wire                       job_live;
    wire                       job_id_match;

    // Gate and rate window helpers
    reg  signed [IW-1:0] mean_delta_reg;
    wire signed [IW-1:0] gate_limit;
    wire signed [IW-1:0] gate_floor;
    wire                 gate_reject;
    reg                  gate_reject_reg;
    reg  signed [IW-1:0] rate_diff;
    reg                  rate_fit;

    function automatic [EW-1:0] epoch_of;
        input [ARB_W-1:0] index;
        begin
            epoch_of = port_epoch[index*EW +: EW];
        end
    endfunction

    function automatic [7:0] count_up;
        input [7:0] value;
        begin
            count_up = value + {7'd0, ~&value};
        end
    endfunction

    function automatic due;
        input [31:0] now_value;
        input [31:0] deadline;
        /* verilator lint_off UNUSEDSIGNAL */
        reg   [31:0] distance;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            // Compare in wrapped order, a deadline is at most 2^31 cycles ahead
            distance = now_value - deadline;
            due = ~distance[31];
        end
    endfunction

    function automatic [QW-1:0] tx_request;
        input [3:0]                  msg_type;
        input [3:0]                  slot;
        input [15:0]                 seq;
        input [15:0]                 flags;
        input [63:0]                 corr;
        input [7:0]                  log_interval;
        input [EW-1:0]               epoch;
        input [WW-1:0]               body_ts;
        input [`ATW_PORTID_W-1:0]    body_id;
        reg   [QW-1:0]               word;
        begin
            word = {QW{1'b0}};
            word[`ATW_Q_HANDLE]     = {slot, 2'd0, msg_type, `ATW_ENG_PDELAY};
            word[`ATW_Q_TYPE]       = msg_type;
            word[`ATW_Q_MAJOR_SDO]  = `ATW_SDO_CMLDS;
            word[`ATW_Q_SEQ]        = seq;
            word[`ATW_Q_FLAGS]      = flags;
            word[`ATW_Q_CORR]       = corr;
            word[`ATW_Q_LOG_INT]    = log_interval;
            word[`ATW_Q_PORT_EPOCH] = epoch;
            word[`ATW_Q_BODY]       = {{(`ATW_BODY_W - 160){1'b0}}, body_id, body_ts};
            tx_request = word;
        end
    endfunction

    // Round robin over ports
    atw_rr_arb #(
        .N(NP)
    ) u_rec_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (rec_valid),
        .advance    (rec_take),
        .grant      (rec_grant),
        .grant_index(rec_grant_index),
        .grant_valid(rec_grant_valid)
    );

    atw_rr_arb #(
        .N(NP)
    ) u_desc_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (desc_valid),
        .advance    (desc_take),
        .grant      (desc_grant),
        .grant_index(desc_grant_index),
        .grant_valid(desc_grant_valid)
    );

    // Records go first and descriptors last, so a descriptor flood cannot starve the timers
    assign rec_take   = (state_reg == S_IDLE) && rec_grant_valid;
    assign desc_take  = (state_reg == S_IDLE) && !rec_grant_valid && !timer_any && desc_grant_valid;
    assign rec_ready  = rec_take ? rec_grant : {NP{1'b0}};
    assign desc_ready = desc_take ? desc_grant : {NP{1'b0}};

    // Decode the granted record
    assign rec_word    = rec_data[rec_grant_index*RW +: RW];
    assign rec_handle  = rec_word[`ATW_R_HANDLE];
    assign rec_ts      = rec_word[`ATW_R_TS_LOCAL];
    assign rec_port    = rec_grant_index;
    assign rec_live    = (rec_word[`ATW_R_PORT_EPOCH] == epoch_of(rec_port)) && !port_rst[rec_port];
    assign rec_is_req  = (rec_handle[`ATW_H_ENG] == `ATW_ENG_PDELAY)
                      && (rec_handle[`ATW_H_TYPE] == `ATW_MSG_PDELAY_REQ);
    assign rec_is_resp = (rec_handle[`ATW_H_ENG] == `ATW_ENG_PDELAY)
                      && (rec_handle[`ATW_H_TYPE] == `ATW_MSG_PDELAY_RESP);
    assign rec_req_match = rec_live && rec_is_req && ex_open[rec_port] && !ex_have_t1[rec_port]
                        && (rec_handle[`ATW_H_SLOT] == ex_slot[rec_port])
                        && (rec_word[`ATW_R_SEQ] == ex_seq[rec_port]);
    assign rec_resp_match = rec_live && rec_is_resp && rsp_wait[rec_port]
                         && (rec_handle[`ATW_H_SLOT] == rsp_slot[rec_port])
                         && (rec_word[`ATW_R_SEQ] == rsp_seq[rec_port]);

    // Decode the current descriptor
    assign job_type       = job_desc_reg[`ATW_D_TYPE];
    assign job_seq        = job_desc_reg[`ATW_D_SEQ];
    assign job_flags      = job_desc_reg[`ATW_D_FLAGS];
    assign job_corr       = job_desc_reg[`ATW_D_CORR];
    assign job_src_id     = job_desc_reg[`ATW_D_SRC_ID];
    assign job_ts         = job_desc_reg[`ATW_D_TS_LOCAL];
    assign job_desc_epoch = job_desc_reg[`ATW_D_PORT_EPOCH];
    assign job_body       = job_desc_reg[`ATW_D_BODY];
    assign job_body_ts    = job_body[`ATW_B_PD_TS];
    assign job_body_id    = job_body[`ATW_B_PD_REQ_ID];
    assign own_id         = {cfg_clock_id, {13'd0, job_port_wide} + 16'd1};
    assign job_live       = (job_epoch_reg == epoch_of(job_port_reg)) && !port_rst[job_port_reg];
    assign job_id_match   = (job_seq == ex_seq[job_port_reg]) && (job_body_id == own_id);

    // Widen the port index for identities and tags
    always @(*) begin
        job_port_wide = {PW{1'b0}};
        job_port_wide[ARB_W-1:0] = job_port_reg;
    end

    // Scan the deadlines of every port
    always @(*) begin : timer_scan
        integer p;

        timer_any  = 1'b0;
        timer_port = {ARB_W{1'b0}};
        for (p = NP - 1; p >= 0; p = p - 1) begin
            // Hold the timers of a port in reset, or they would fire every cycle
            timeout_due[p] = !port_rst[p] && ex_open[p] && due(now_reg, timeout_at[p]);
            pause_due[p]   = !port_rst[p] && paused[p] && due(now_reg, pause_at[p]);
            req_due[p]     = !port_rst[p] && cfg_enable_reg && !paused[p] && due(now_reg, req_at[p]);
            if (timeout_due[p] || pause_due[p] || req_due[p]) begin
                timer_any  = 1'b1;
                timer_port = p[ARB_W-1:0];
            end
        end
    end

    // Pick the lowest port with a queued divide
    always @(*) begin : divide_pick
        integer p;

        div_pend_any  = 1'b0;
        div_pick      = {ARB_W{1'b0}};
        div_pick_wide = {PW{1'b0}};
        for (p = NP - 1; p >= 0; p = p - 1) begin
            if (div_pend[p]) begin
                div_pend_any = 1'b1;
                div_pick     = p[ARB_W-1:0];
            end
        end
        div_pick_wide[ARB_W-1:0] = div_pick;
    end

    // Decide asCapable
    always @(*) begin : capable_decide
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            as_capable_next[p] = cfg_enable_reg && delay_valid[p] && nrr_valid[p]
                              && !multi_block[p] && !port_rst[p]
                              && (lost_count[p] < cfg_allowed_lost_reg)
                              && ($signed(delay_value[p]) <= $signed({16'd0, cfg_delay_thresh_reg, 16'd0}));
        end
    end

    // Compare a new delay with the published one
    assign gate_limit  = {{(IW - 48){1'b0}}, cfg_gate_reg, 16'd0};
    assign gate_floor  = -gate_limit;
    assign gate_reject = (cfg_gate_reg != 32'd0) && delay_valid[job_port_reg]
                      && ((mean_delta_reg > gate_limit) || (mean_delta_reg < gate_floor));

    always @(*) begin
        rate_diff     = ivl_a_reg - ivl_b_reg;
        rate_fit      = !ivl_b_reg[IW-1] && (ivl_b_reg[IW-1:8] != 56'd0)
                     && (ivl_b_reg[IW-1:56] == 8'd0)
                     && ((rate_diff[IW-1:46] == 18'd0) || (&rate_diff[IW-1:46]));
    end

    // Main sequencer
    always @(posedge clk) begin : sequencer
        integer p;

        count_inc <= {NP*NUM_CNT{1'b0}};
        irq_event <= {`ATW_IRQ_W{1'b0}};
        now_reg   <= now_reg + 32'd1;

        // Drop outputs once taken
        for (p = 0; p < NP; p = p + 1) begin
            if (req_valid_reg[p] && req_ready[p]) begin
                req_valid_reg[p] <= 1'b0;
                count_inc[p*NUM_CNT + CNT_TX_REQ] <= 1'b1;
            end
            if (resp_valid_reg[p] && resp_ready[p]) begin
                resp_valid_reg[p] <= 1'b0;
                count_inc[p*NUM_CNT + CNT_TX_RESP] <= 1'b1;
            end
            if (rfu_valid_reg[p] && rfu_ready[p]) begin
                rfu_valid_reg[p] <= 1'b0;
            end
        end

        if (mul_valid_reg && mul_req_ready) begin
            mul_valid_reg <= 1'b0;
        end

        if (div_valid_reg && div_req_ready) begin
            div_valid_reg <= 1'b0;
        end

        // Issue one queued divide at a time
        if (!div_busy_reg && div_pend_any) begin
            div_pend[div_pick]  <= 1'b0;
            div_valid_reg       <= 1'b1;
            div_busy_reg        <= 1'b1;
            div_num_reg         <= div_pend_num[div_pick];
            div_den_reg         <= div_pend_den[div_pick];
            div_tag_reg         <= {1'b1, epoch_of(div_pick), div_pick_wide};
        end

        // Store a returned rate ratio
        if (div_busy_reg && div_rsp_valid && (div_rsp_tag == div_tag_reg)) begin
            div_busy_reg <= 1'b0;
            if ((div_tag_reg[PW +: EW] == epoch_of(div_port)) && !port_rst[div_port]
                && !div_rsp_ovf
                && ((div_rsp_quot[47:31] == 17'd0) || (&div_rsp_quot[47:31]))) begin
                nrr_value[div_port] <= div_rsp_quot[31:0];
                nrr_valid[div_port] <= 1'b1;
            end
        end

        case (state_reg)
            S_IDLE: begin
                if (rec_take) begin
                    // Two-step record
                    if (rec_req_match) begin
                        ex_t1[rec_port]      <= rec_word[`ATW_R_TS_LOCAL];
                        ex_have_t1[rec_port] <= 1'b1;
                        if (ex_have_resp[rec_port] && ex_have_fu[rec_port]) begin
                            job_port_reg  <= rec_port;
                            job_epoch_reg <= epoch_of(rec_port);
                            state_reg     <= S_PARTS;
                        end
                    end else if (rec_resp_match) begin
                        rsp_wait[rec_port] <= 1'b0;
                        if (!rfu_valid_reg[rec_port]) begin
                            rfu_valid_reg[rec_port] <= 1'b1;
                            rfu_data_reg[rec_port]  <= tx_request(
                                `ATW_MSG_PDELAY_RFU, rsp_slot[rec_port], rsp_seq[rec_port], 16'd0,
                                {48'd0, rec_ts[`ATW_TS_FRAC]},
                                8'h7F, epoch_of(rec_port),
                                {rec_ts[`ATW_TS_SEC], 2'b00, rec_ts[`ATW_TS_NS]},
                                rsp_req_id[rec_port]);
                        end
                    end else begin
                        count_inc[rec_port*NUM_CNT + CNT_REC_MISMATCH] <= 1'b1;
                    end
                end else if (desc_take) begin
                    job_desc_reg  <= desc_data[desc_grant_index*DW +: DW];
                    job_port_reg  <= desc_grant_index;
                    job_epoch_reg <= epoch_of(desc_grant_index);
                    state_reg     <= S_DESC;
                end else if (timer_any) begin
                    if (timeout_due[timer_port]) begin
                        // Response lost
                        ex_open[timer_port]    <= 1'b0;
                        ex_done[timer_port]    <= 1'b0;
                        lost_count[timer_port] <= count_up(lost_count[timer_port]);
                        count_inc[timer_port*NUM_CNT + CNT_LOST] <= 1'b1;
                    end else if (pause_due[timer_port]) begin
                        paused[timer_port]      <= 1'b0;
                        multi_count[timer_port] <= 8'd0;
                        req_at[timer_port]      <= now_reg;
                    end else begin
                        // Send the next Pdelay_Req
                        req_at[timer_port] <= req_at[timer_port] + cfg_interval_reg;
                        if (due(now_reg, req_at[timer_port] + cfg_interval_reg)) begin
                            req_at[timer_port] <= now_reg + cfg_interval_reg;
                        end
                        if (!req_valid_reg[timer_port]) begin
                            ex_open[timer_port]      <= 1'b1;
                            ex_done[timer_port]      <= 1'b0;
                            ex_have_t1[timer_port]   <= 1'b0;
                            ex_have_resp[timer_port] <= 1'b0;
                            ex_have_fu[timer_port]   <= 1'b0;
                            ex_seq[timer_port]       <= ex_seq[timer_port] + 16'd1;
                            ex_slot[timer_port]      <= ex_slot[timer_port] + 4'd1;
                            timeout_at[timer_port]   <= now_reg + cfg_timeout_reg;
                            req_valid_reg[timer_port] <= 1'b1;
                            req_data_reg[timer_port]  <= tx_request(
                                `ATW_MSG_PDELAY_REQ, ex_slot[timer_port] + 4'd1,
                                ex_seq[timer_port] + 16'd1, 16'd0, 64'd0,
                                cfg_log_interval_reg, epoch_of(timer_port),
                                {WW{1'b0}}, {`ATW_PORTID_W{1'b0}});
                        end
                    end
                end
            end

            S_DESC: begin
                state_reg <= S_IDLE;
                if (job_live && (job_desc_epoch == job_epoch_reg) && cfg_enable_reg) begin
                    case (job_type)
                        `ATW_MSG_PDELAY_REQ: begin
                            // Answer with a two-step Pdelay_Resp unless the request repeats
                            count_inc[job_port_reg*NUM_CNT + CNT_RX_REQ] <= 1'b1;
                            if (rsp_answered[job_port_reg] && (job_seq == rsp_seq[job_port_reg])
                                && (job_src_id == rsp_req_id[job_port_reg])) begin
                                count_inc[job_port_reg*NUM_CNT + CNT_REQ_REPEAT] <= 1'b1;
                            end else if (!resp_valid_reg[job_port_reg]) begin
                                rsp_answered[job_port_reg] <= 1'b1;
                                rsp_wait[job_port_reg]   <= 1'b1;
                                rsp_seq[job_port_reg]    <= job_seq;
                                rsp_slot[job_port_reg]   <= rsp_slot[job_port_reg] + 4'd1;
                                rsp_req_id[job_port_reg] <= job_src_id;
                                resp_valid_reg[job_port_reg] <= 1'b1;
                                resp_data_reg[job_port_reg]  <= tx_request(
                                    `ATW_MSG_PDELAY_RESP, rsp_slot[job_port_reg] + 4'd1, job_seq,
                                    16'd1 << `ATW_FLAG_TWO_STEP, {48'd0, job_ts[`ATW_TS_FRAC]},
                                    8'h7F, job_epoch_reg,
                                    {job_ts[`ATW_TS_SEC], 2'b00, job_ts[`ATW_TS_NS]},
                                    job_src_id);
                            end
                        end

                        `ATW_MSG_PDELAY_RESP: begin
                            count_inc[job_port_reg*NUM_CNT + CNT_RX_RESP] <= 1'b1;
                            if ((ex_open[job_port_reg] || ex_done[job_port_reg]) && job_id_match
                                && ex_have_resp[job_port_reg]) begin
                                // Second response, abandon the exchange
                                ex_open[job_port_reg] <= 1'b0;
                                ex_done[job_port_reg] <= 1'b0;
                                multi_count[job_port_reg] <= count_up(multi_count[job_port_reg]);
                                count_inc[job_port_reg*NUM_CNT + CNT_MULTI_RESP] <= 1'b1;
                                irq_event[`ATW_IRQ_MULTI_RESP] <= 1'b1;
                                if (count_up(multi_count[job_port_reg]) >= cfg_multi_limit_reg) begin
                                    multi_block[job_port_reg] <= 1'b1;
                                    paused[job_port_reg]      <= 1'b1;
                                    pause_at[job_port_reg]    <= now_reg + cfg_pause_reg;
                                end
                            end else if (ex_open[job_port_reg] && job_id_match) begin
                                ex_have_resp[job_port_reg] <= 1'b1;
                                ex_t4[job_port_reg]        <= job_ts;
                                ex_t2[job_port_reg]        <= job_body_ts;
                                ex_resp_id[job_port_reg]   <= job_src_id;
                                ex_two_step[job_port_reg]  <= job_flags[`ATW_FLAG_TWO_STEP];
                                if (job_flags[`ATW_FLAG_TWO_STEP]) begin
                                    ex_t2_corr[job_port_reg] <= job_corr[CW-1:0];
                                end else begin
                                    // One-step: rebuild t3 from t2 and the turnaround
                                    ex_t2_corr[job_port_reg] <= {CW{1'b0}};
                                    ex_t3[job_port_reg]      <= job_body_ts;
                                    ex_t3_corr[job_port_reg] <= job_corr[CW-1:0];
                                    ex_have_fu[job_port_reg] <= 1'b1;
                                    if (ex_have_t1[job_port_reg]) begin
                                        state_reg <= S_PARTS;
                                    end
                                end
                            end
                        end

                        `ATW_MSG_PDELAY_RFU: begin
                            count_inc[job_port_reg*NUM_CNT + CNT_RX_RESP_FU] <= 1'b1;
                            if (ex_open[job_port_reg] && job_id_match && ex_have_resp[job_port_reg]
                                && ex_two_step[job_port_reg] && !ex_have_fu[job_port_reg]
                                && (job_src_id == ex_resp_id[job_port_reg])) begin
                                ex_have_fu[job_port_reg] <= 1'b1;
                                ex_t3[job_port_reg]      <= job_body_ts;
                                ex_t3_corr[job_port_reg] <= job_corr[CW-1:0];
                                if (ex_have_t1[job_port_reg]) begin
                                    state_reg <= S_PARTS;
                                end
                            end
                        end

                        default: begin
                        end
                    endcase
                end
            end

            S_PARTS: begin
                // Split t4 - t1 and t3 - t2
                ex_open[job_port_reg] <= 1'b0;
                ex_done[job_port_reg] <= 1'b1;
                parts_a_reg <= time_parts(ex_t4[job_port_reg][`ATW_TS_SEC],
                                          {2'b00, ex_t4[job_port_reg][`ATW_TS_NS]},
                                          ex_t4[job_port_reg][`ATW_TS_FRAC],
                                          ex_t1[job_port_reg][`ATW_TS_SEC],
                                          {2'b00, ex_t1[job_port_reg][`ATW_TS_NS]},
                                          ex_t1[job_port_reg][`ATW_TS_FRAC]);
                parts_b_reg <= time_parts(ex_t3[job_port_reg][`ATW_WTS_SEC],
                                          ex_t3[job_port_reg][`ATW_WTS_NS], 16'd0,
                                          ex_t2[job_port_reg][`ATW_WTS_SEC],
                                          ex_t2[job_port_reg][`ATW_WTS_NS], 16'd0);
                state_reg   <= S_IVL;
            end

            S_IVL: begin
                ivl_a_reg <= parts_interval(parts_a_reg);
                ivl_b_reg <= parts_interval(parts_b_reg)
                           + {{(IW - CW){ex_t3_corr[job_port_reg][CW-1]}}, ex_t3_corr[job_port_reg]}
                           - {{(IW - CW){ex_t2_corr[job_port_reg][CW-1]}}, ex_t2_corr[job_port_reg]};
                state_reg <= S_MUL_REQ;
            end

            S_MUL_REQ: begin
                // Scale the round trip by the neighbor rate ratio
                if (!mul_valid_reg) begin
                    mul_valid_reg <= 1'b1;
                    mul_a_reg     <= ivl_a_reg[`ATW_MUL_A_W-1:0];
                    mul_b_reg     <= nrr_valid[job_port_reg] ? nrr_value[job_port_reg] : 32'd0;
                    mul_tag_reg   <= {1'b0, job_epoch_reg, job_port_wide};
                    state_reg     <= S_MUL_WAIT;
                end
            end

            S_MUL_WAIT: begin
                if (mul_rsp_valid && (mul_rsp_tag == mul_tag_reg)) begin
                    product_reg <= mul_rsp_product;
                    state_reg   <= S_MEAN;
                end
            end

            S_MEAN: begin
                mean_reg  <= (ivl_a_reg
                            + {{(IW + `ATW_RATE_SHIFT - `ATW_MUL_P_W){product_reg[`ATW_MUL_P_W-1]}},
                               product_reg[`ATW_MUL_P_W-1:`ATW_RATE_SHIFT]}
                            - ivl_b_reg) >>> 1;
                state_reg <= S_CHECK;
            end

            S_CHECK: begin
                mean_delta_reg <= mean_reg - $signed(delay_value[job_port_reg]);
                state_reg      <= S_COMPARE;
            end

            S_COMPARE: begin
                gate_reject_reg <= gate_reject;
                state_reg       <= S_GATE;
            end

            S_GATE: begin
                state_reg <= S_IDLE;
                if (job_live) begin
                    lost_count[job_port_reg]  <= 8'd0;
                    multi_count[job_port_reg] <= 8'd0;
                    if (!paused[job_port_reg]) begin
                        multi_block[job_port_reg] <= 1'b0;
                    end
                    if (gate_reject_reg && (count_up(gate_count[job_port_reg]) < cfg_gate_limit_reg)) begin
                        gate_count[job_port_reg] <= count_up(gate_count[job_port_reg]);
                        count_inc[job_port_reg*NUM_CNT + CNT_OUTLIER] <= 1'b1;
                    end else begin
                        // Publish, or re-seed after too many rejections
                        if (gate_reject_reg) begin
                            count_inc[job_port_reg*NUM_CNT + CNT_OUTLIER] <= 1'b1;
                        end
                        gate_count[job_port_reg]  <= 8'd0;
                        delay_value[job_port_reg] <= mean_reg;
                        delay_valid[job_port_reg] <= 1'b1;
                        if (ref_valid[job_port_reg]) begin
                            state_reg <= S_NRR_PARTS;
                        end else begin
                            ref_valid[job_port_reg]   <= 1'b1;
                            ref_count[job_port_reg]   <= 8'd0;
                            ref_t3[job_port_reg]      <= ex_t3[job_port_reg];
                            ref_t3_corr[job_port_reg] <= ex_t3_corr[job_port_reg];
                            ref_t4[job_port_reg]      <= ex_t4[job_port_reg];
                        end
                    end
                end
            end

            S_NRR_PARTS: begin
                // Split t3[n] - t3[0] and t4[n] - t4[0]
                parts_a_reg <= time_parts(ex_t3[job_port_reg][`ATW_WTS_SEC],
                                          ex_t3[job_port_reg][`ATW_WTS_NS], 16'd0,
                                          ref_t3[job_port_reg][`ATW_WTS_SEC],
                                          ref_t3[job_port_reg][`ATW_WTS_NS], 16'd0);
                parts_b_reg <= time_parts(ex_t4[job_port_reg][`ATW_TS_SEC],
                                          {2'b00, ex_t4[job_port_reg][`ATW_TS_NS]},
                                          ex_t4[job_port_reg][`ATW_TS_FRAC],
                                          ref_t4[job_port_reg][`ATW_TS_SEC],
                                          {2'b00, ref_t4[job_port_reg][`ATW_TS_NS]},
                                          ref_t4[job_port_reg][`ATW_TS_FRAC]);
                state_reg   <= S_NRR_IVL;
            end

            S_NRR_IVL: begin
                ivl_a_reg <= parts_interval(parts_a_reg)
                           + {{(IW - CW){ex_t3_corr[job_port_reg][CW-1]}}, ex_t3_corr[job_port_reg]}
                           - {{(IW - CW){ref_t3_corr[job_port_reg][CW-1]}}, ref_t3_corr[job_port_reg]};
                ivl_b_reg <= parts_interval(parts_b_reg);
                state_reg <= S_DIV_REQ;

                // Move the reference once the window is full
                ref_count[job_port_reg] <= ref_count[job_port_reg] + 8'd1;
                if (ref_count[job_port_reg] + 8'd1 >= cfg_nrr_window_reg) begin
                    ref_count[job_port_reg]   <= 8'd0;
                    ref_t3[job_port_reg]      <= ex_t3[job_port_reg];
                    ref_t3_corr[job_port_reg] <= ex_t3_corr[job_port_reg];
                    ref_t4[job_port_reg]      <= ex_t4[job_port_reg];
                end
            end

            S_DIV_REQ: begin
                // Queue epsilon = (dt3 - dt4) x 2^41 / dt4 with dt4 taken in 2^-8 ns
                state_reg <= S_IDLE;
                if (rate_fit && job_live) begin
                    div_pend[job_port_reg]     <= 1'b1;
                    div_pend_num[job_port_reg] <= {rate_diff[46:0], 33'd0};
                    div_pend_den[job_port_reg] <= ivl_b_reg[55:8];
                end
            end

            default: begin
                state_reg <= S_IDLE;
            end
        endcase

        // Publish asCapable
        as_capable <= as_capable_next;
        if (as_capable != as_capable_next) begin
            irq_event[`ATW_IRQ_AS_CAPABLE] <= 1'b1;
        end

        // Restart the request timers when the interval is rewritten
        if (interval_write) begin
            for (p = 0; p < NP; p = p + 1) begin
                req_at[p] <= now_reg + 32'd1;
            end
        end

        // Clear a port held in reset
        for (p = 0; p < NP; p = p + 1) begin
            if (port_rst[p]) begin
                ex_open[p]        <= 1'b0;
                ex_done[p]        <= 1'b0;
                ex_have_t1[p]     <= 1'b0;
                ex_have_resp[p]   <= 1'b0;
                ex_have_fu[p]     <= 1'b0;
                ref_valid[p]      <= 1'b0;
                ref_count[p]      <= 8'd0;
                delay_valid[p]    <= 1'b0;
                nrr_valid[p]      <= 1'b0;
                delay_value[p]    <= {IW{1'b0}};
                nrr_value[p]      <= {`ATW_RATE_W{1'b0}};
                lost_count[p]     <= 8'd0;
                multi_count[p]    <= 8'd0;
                gate_count[p]     <= 8'd0;
                multi_block[p]    <= 1'b0;
                paused[p]         <= 1'b0;
                rsp_wait[p]       <= 1'b0;
                rsp_answered[p]   <= 1'b0;
                div_pend[p]       <= 1'b0;
                req_valid_reg[p]  <= 1'b0;
                resp_valid_reg[p] <= 1'b0;
                rfu_valid_reg[p]  <= 1'b0;
                req_at[p]         <= now_reg + 32'd1;
            end
        end

        // Core reset
        if (!rst_n) begin
            state_reg     <= S_IDLE;
            now_reg       <= 32'd0;
            mul_valid_reg <= 1'b0;
            div_valid_reg <= 1'b0;
            div_busy_reg  <= 1'b0;
            as_capable    <= {NP{1'b0}};
            irq_event     <= {`ATW_IRQ_W{1'b0}};
            count_inc     <= {NP*NUM_CNT{1'b0}};
            ex_open       <= {NP{1'b0}};
            ex_done       <= {NP{1'b0}};
            ex_have_t1    <= {NP{1'b0}};
            ex_have_resp  <= {NP{1'b0}};
            ex_have_fu    <= {NP{1'b0}};
            ex_two_step   <= {NP{1'b0}};
            ref_valid     <= {NP{1'b0}};
            delay_valid   <= {NP{1'b0}};
            nrr_valid     <= {NP{1'b0}};
            multi_block   <= {NP{1'b0}};
            paused        <= {NP{1'b0}};
            rsp_wait      <= {NP{1'b0}};
            rsp_answered  <= {NP{1'b0}};
            div_pend      <= {NP{1'b0}};
            req_valid_reg <= {NP{1'b0}};
            resp_valid_reg <= {NP{1'b0}};
            rfu_valid_reg <= {NP{1'b0}};
            for (p = 0; p < NP; p = p + 1) begin
                ex_seq[p]      <= 16'd0;
                ex_slot[p]     <= 4'd0;
                rsp_slot[p]    <= 4'd0;
                ref_count[p]   <= 8'd0;
                delay_value[p] <= {IW{1'b0}};
                nrr_value[p]   <= {`ATW_RATE_W{1'b0}};
                lost_count[p]  <= 8'd0;
                multi_count[p] <= 8'd0;
                gate_count[p]  <= 8'd0;
                req_at[p]      <= 32'd1;
                timeout_at[p]  <= 32'd0;
                pause_at[p]    <= 32'd0;
            end
        end
    end

    // Registers and counters
    always @(*) begin : register_status
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            port_status[p*32 +: 32] = {gate_count[p], multi_count[p], lost_count[p],
                                       3'd0, paused[p], multi_block[p], nrr_valid[p],
                                       delay_valid[p], as_capable[p]};
        end
    end

    atw_pdelay_regs #(
        .NUM_PORTS(NP),
        .NUM_CNT  (NUM_CNT)
    ) u_regs (
        .clk             (clk),
        .rst_n           (rst_n),
        .reg_valid       (reg_valid),
        .reg_write       (reg_write),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_rdata       (reg_rdata),
        .reg_hit         (reg_hit),
        .count_inc       (count_inc),
        .port_delay      (link_delay),
        .port_nrr        (nrr_flat),
        .port_status     (port_status),
        .cfg_enable      (cfg_enable_reg),
        .cfg_interval    (cfg_interval_reg),
        .cfg_log_interval(cfg_log_interval_reg),
        .cfg_timeout     (cfg_timeout_reg),
        .cfg_nrr_window  (cfg_nrr_window_reg),
        .cfg_allowed_lost(cfg_allowed_lost_reg),
        .cfg_multi_limit (cfg_multi_limit_reg),
        .cfg_pause       (cfg_pause_reg),
        .cfg_delay_thresh(cfg_delay_thresh_reg),
        .cfg_gate        (cfg_gate_reg),
        .cfg_gate_limit  (cfg_gate_limit_reg),
        .interval_write  (interval_write)
    );

    // Drive the outputs
    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_out
            assign req_data[g*QW +: QW]                    = req_data_reg[g];
            assign resp_data[g*QW +: QW]                   = resp_data_reg[g];
            assign rfu_data[g*QW +: QW]                    = rfu_data_reg[g];
            assign link_delay[g*IW +: IW]                  = delay_value[g];
            assign nrr_flat[g*`ATW_RATE_W +: `ATW_RATE_W]  = nrr_valid[g] ? nrr_value[g] : {`ATW_RATE_W{1'b0}};
        end
    endgenerate

    assign nrr           = nrr_flat;
    assign req_valid     = req_valid_reg;
    assign resp_valid    = resp_valid_reg;
    assign rfu_valid     = rfu_valid_reg;
    assign mul_req_valid = mul_valid_reg;
    assign mul_req_a     = mul_a_reg;
    assign mul_req_b     = mul_b_reg;
    assign mul_req_tag   = mul_tag_reg;
    assign div_req_valid = div_valid_reg;
    assign div_req_num   = div_num_reg;
    assign div_req_den   = div_den_reg;
    assign div_req_tag   = div_tag_reg;
    assign div_port      = div_tag_reg[ARB_W-1:0];

endmodule
