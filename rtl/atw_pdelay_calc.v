// Atwater-PTP peer delay calculator

`include "atw_defs.vh"

module atw_pdelay_calc #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter WORD_W       = 256
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,

    input wire [ 7:0] cfg_nrr_window,
    input wire [31:0] cfg_gate,
    input wire [ 7:0] cfg_gate_limit,
    input wire        cfg_select_min,
    input wire [ 2:0] cfg_select_window,
    input wire        select_write,

    // Exchange words from the initiator
    input wire                    exchange_write,
    input wire [PORT_INDEX_W-1:0] exchange_write_port,
    input wire [             1:0] exchange_write_index,
    input wire [      WORD_W-1:0] exchange_write_data,
    input wire [ 4*NUM_PORTS-1:0] exchange_valid,

    // Follow_Up body read of the responder
    input  wire                    body_read,
    input  wire [PORT_INDEX_W-1:0] body_read_port,
    output wire                    body_read_grant,
    output wire [      WORD_W-1:0] body_read_data,

    // Completed exchanges
    input  wire [   NUM_PORTS-1:0] done_pend,
    output wire                    done_take,
    output wire [PORT_INDEX_W-1:0] done_take_port,

    // Shared multiplier and divider
    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag,
    output wire                        div_req_valid,
    input  wire                        div_req_ready,
    output wire [    `ATW_DIV_N_W-1:0] div_req_num,
    output wire [    `ATW_DIV_D_W-1:0] div_req_den,
    output wire [`ATW_ARITH_TAG_W-1:0] div_req_tag,
    input  wire                        div_rsp_valid,
    input  wire [    `ATW_DIV_Q_W-1:0] div_rsp_quot,
    input  wire                        div_rsp_ovf,
    input  wire [`ATW_ARITH_TAG_W-1:0] div_rsp_tag,

    // Published results
    output wire [            NUM_PORTS-1:0] delay_valid,
    output wire [            NUM_PORTS-1:0] nrr_valid,
    output wire [ NUM_PORTS*`ATW_IVL_W-1:0] delay_value,
    output wire [NUM_PORTS*`ATW_RATE_W-1:0] nrr_value,
    output wire [          NUM_PORTS*8-1:0] gate_count,
    output wire [            NUM_PORTS-1:0] outlier_inc
);

    `include "atw_time_fn.vh"

    localparam NP = NUM_PORTS;
    localparam PW = `ATW_PORT_W;
    localparam EW = `ATW_EPOCH_W;
    localparam TW = `ATW_TS_W;
    localparam WW = `ATW_WTS_W;
    localparam IW = `ATW_IVL_W;
    localparam RW = `ATW_RATE_W;
    localparam CW = 48;
    localparam XW = `ATW_PARTS_W;
    localparam WINDOW_W = 7 * 48 + 6;
    localparam REFERENCE_W = TW + WW + CW + 9;

    // Calculator states
    localparam [4:0] C_IDLE = 5'd0;
    localparam [4:0] C_PARTS = 5'd1;
    localparam [4:0] C_SECONDS = 5'd2;
    localparam [4:0] C_IVL = 5'd3;
    localparam [4:0] C_CORR = 5'd4;
    localparam [4:0] C_MUL_REQ = 5'd5;
    localparam [4:0] C_MUL_WAIT = 5'd6;
    localparam [4:0] C_MEAN = 5'd7;
    localparam [4:0] C_SEL_PUSH = 5'd8;
    localparam [4:0] C_SEL_WAIT = 5'd9;
    localparam [4:0] C_CHECK = 5'd10;
    localparam [4:0] C_COMPARE = 5'd11;
    localparam [4:0] C_GATE = 5'd12;
    localparam [4:0] C_NRR_PARTS = 5'd13;
    localparam [4:0] C_NRR_SECONDS = 5'd14;
    localparam [4:0] C_NRR_IVL = 5'd15;
    localparam [4:0] C_NRR_CORR = 5'd16;
    localparam [4:0] C_NRR_FIT = 5'd17;
    localparam [4:0] C_DIV_REQ = 5'd18;
    localparam [4:0] C_FETCH = 5'd19;

    reg         [                 4:0] state_reg;
    reg         [                 4:0] state_next;
    reg         [    PORT_INDEX_W-1:0] port_reg;
    reg         [    PORT_INDEX_W-1:0] port_next;
    reg         [              EW-1:0] epoch_reg;
    reg                                moved_reg;
    reg         [              EW-1:0] epoch_next;

    // Job datapath
    reg         [              TW-1:0] t1_reg;
    reg         [              TW-1:0] t1_next;
    reg         [              WW-1:0] t2_reg;
    reg         [              WW-1:0] t2_next;
    reg         [              CW-1:0] t2_corr_reg;
    reg         [              CW-1:0] t2_corr_next;
    reg         [              WW-1:0] t3_reg;
    reg         [              WW-1:0] t3_next;
    reg         [              CW-1:0] t3_corr_reg;
    reg         [              CW-1:0] t3_corr_next;
    reg                                two_step_reg;
    reg                                two_step_next;
    reg         [              TW-1:0] t4_reg;
    reg         [              TW-1:0] t4_next;
    reg         [              XW-1:0] parts_a_reg;
    reg         [              XW-1:0] parts_a_next;
    reg         [              XW-1:0] parts_b_reg;
    reg         [              XW-1:0] parts_b_next;
    reg signed  [                47:0] sec_ns_a_reg;
    reg signed  [                47:0] sec_ns_a_next;
    reg signed  [                47:0] sec_ns_b_reg;
    reg signed  [                47:0] sec_ns_b_next;
    reg signed  [              IW-1:0] corr_diff_reg;
    reg signed  [              IW-1:0] corr_diff_next;
    reg signed  [              IW-1:0] ivl_a_reg;
    reg signed  [              IW-1:0] ivl_a_next;
    reg signed  [              IW-1:0] ivl_b_reg;
    reg signed  [              IW-1:0] ivl_b_next;
    reg signed  [              IW-1:0] diff_reg;
    reg signed  [              IW-1:0] diff_next;
    /* verilator lint_off UNUSEDSIGNAL */
    reg         [    `ATW_MUL_P_W-1:0] product_reg;
    reg         [    `ATW_MUL_P_W-1:0] product_next;
    reg signed  [              IW-1:0] mean_reg;
    reg signed  [              IW-1:0] mean_next;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed  [              IW-1:0] chosen_reg;
    reg signed  [              IW-1:0] chosen_next;
    reg signed  [              IW-1:0] delta_reg;
    reg signed  [              IW-1:0] delta_next;
    reg signed  [              IW-1:0] spread_reg;
    reg signed  [              IW-1:0] spread_next;
    reg                                reject_reg;
    reg                                reject_next;
    reg                                spread_far_reg;
    reg                                spread_far_next;

    // Multiply request
    reg                                mul_valid_reg;
    reg                                mul_valid_next;
    reg         [    `ATW_MUL_A_W-1:0] mul_a_reg;
    reg         [    `ATW_MUL_A_W-1:0] mul_a_next;
    reg         [    `ATW_MUL_B_W-1:0] mul_b_reg;
    reg         [    `ATW_MUL_B_W-1:0] mul_b_next;
    reg         [`ATW_ARITH_TAG_W-1:0] mul_tag_reg;
    reg         [`ATW_ARITH_TAG_W-1:0] mul_tag_next;

    // Helpers
    wire        [    PORT_INDEX_W-1:0] pend_pick;
    wire                               pend_any;
    reg         [              PW-1:0] port_wide;
    wire                               job_live;
    wire signed [              IW-1:0] gate_limit;
    wire signed [              IW-1:0] rate_term;
    wire                               push_valid;
    wire                               sel_valid;
    wire signed [              IW-1:0] sel_value;
    wire                               rate_fit;
    wire                               divide_load;
    wire                               divide_written;
    wire        [    PORT_INDEX_W-1:0] divide_written_port;
    wire                               divide_read;
    wire        [    PORT_INDEX_W-1:0] divide_read_port;
    wire                               divide_read_grant;
    wire                               divide_read_valid;
    wire        [               127:0] divide_read_data;

    // State records of the job port
    wire                               job_start;
    wire                               job_end;
    wire                               exchange_return;
    wire        [                 1:0] exchange_return_index;
    wire        [          WORD_W-1:0] exchange_data;
    wire                               mem_ready;
    wire        [        WINDOW_W-1:0] window;
    wire                               window_current;
    wire        [        WINDOW_W-1:0] window_next;
    wire        [     REFERENCE_W-1:0] reference;
    wire                               reference_load;
    wire        [     REFERENCE_W-1:0] reference_next;

    // State of the job port
    wire                               job_held;
    wire                               job_delay_valid;
    wire signed [              IW-1:0] job_delay;
    wire        [              RW-1:0] job_nrr;
    wire                               job_ref_valid;
    wire        [              WW-1:0] job_ref_t3;
    wire        [              CW-1:0] job_ref_t3_corr;
    wire        [              TW-1:0] job_ref_t4;

    function automatic [EW-1:0] epoch_of;
        input [PORT_INDEX_W-1:0] index;
        begin
            epoch_of = port_epoch[index*EW+:EW];
        end
    endfunction

    // Seconds of an interval in nanoseconds
    function automatic signed [47:0] seconds_ns;
        /* verilator lint_off UNUSEDSIGNAL */
        input [XW-1:0] parts;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed [47:0] seconds;
        begin
            seconds    = {{36{parts[61]}}, parts[61:50]};
            seconds_ns = seconds * 48'sd1000000000;
        end
    endfunction

    // Interval in 2^-16 ns from the seconds product and the other parts
    function automatic signed [IW-1:0] join_parts;
        input signed [47:0] sec_ns;
        /* verilator lint_off UNUSEDSIGNAL */
        input [XW-1:0] parts;
        /* verilator lint_on UNUSEDSIGNAL */
        reg signed [47:0] total_ns;
        begin
            total_ns   = sec_ns + {{15{parts[49]}}, parts[49:17]};
            join_parts = ({{16{total_ns[47]}}, total_ns} <<< 16) + {{47{parts[16]}}, parts[16:0]};
        end
    endfunction

    function automatic signed [IW-1:0] widen_corr;
        input [CW-1:0] corr;
        begin
            widen_corr = {{(IW - CW) {corr[CW-1]}}, corr};
        end
    endfunction

    // Pick the lowest waiting exchange
    atw_pick_lowest #(
        .N      (NP),
        .INDEX_W(PORT_INDEX_W)
    ) u_pend_pick (
        .request(done_pend),
        .found  (pend_any),
        .index  (pend_pick)
    );

    always @(*) begin
        port_wide                   = {PW{1'b0}};
        port_wide[PORT_INDEX_W-1:0] = port_reg;
    end

    // Take the exchange once its words are read, unless a port reset dropped it
    assign done_take      = (state_reg == C_FETCH) && mem_ready && done_pend[port_reg];
    assign done_take_port = port_reg;
    assign job_live       = (epoch_reg == epoch_of(port_reg)) && !port_rst[port_reg] && !moved_reg;
    assign gate_limit     = {{(IW - 48) {1'b0}}, cfg_gate, 16'd0};

    // Read the records as the job starts, write back as it ends
    assign job_start      = (state_reg == C_IDLE) && pend_any;
    assign job_end        = (state_reg != C_IDLE) && (state_next == C_IDLE);

    atw_pdelay_mem #(
        .NUM_PORTS   (NP),
        .PORT_INDEX_W(PORT_INDEX_W),
        .WINDOW_W    (WINDOW_W),
        .REFERENCE_W (REFERENCE_W),
        .WORD_W      (WORD_W)
    ) u_mem (
        .clk                  (clk),
        .rst_n                (rst_n),
        .port_rst             (port_rst),
        .port_epoch           (port_epoch),
        .select_write         (select_write),
        .exchange_write       (exchange_write),
        .exchange_write_port  (exchange_write_port),
        .exchange_write_index (exchange_write_index),
        .exchange_write_data  (exchange_write_data),
        .exchange_valid       (exchange_valid),
        .body_read            (body_read),
        .body_read_port       (body_read_port),
        .body_read_grant      (body_read_grant),
        .body_read_data       (body_read_data),
        .job_start            (job_start),
        .job_start_port       (pend_pick),
        .job_end              (job_end),
        .mem_ready            (mem_ready),
        .exchange_return      (exchange_return),
        .exchange_return_index(exchange_return_index),
        .exchange_data        (exchange_data),
        .window_load          (push_valid),
        .window_next          (window_next),
        .window               (window),
        .window_current       (window_current),
        .reference_load       (reference_load),
        .reference_next       (reference_next),
        .reference            (reference),
        .divide_load          (divide_load),
        .divide_next          ({ivl_b_reg[55:8], diff_reg[46:0], 33'd0}),
        .divide_written       (divide_written),
        .divide_written_port  (divide_written_port),
        .divide_read          (divide_read),
        .divide_read_port     (divide_read_port),
        .divide_read_grant    (divide_read_grant),
        .divide_read_valid    (divide_read_valid),
        .divide_read_data     (divide_read_data)
    );

    // Window selector ahead of the gate
    assign push_valid = (state_reg == C_SEL_PUSH);

    atw_pdelay_select #(
        .WINDOW_W(WINDOW_W)
    ) u_select (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg_min       (cfg_select_min),
        .cfg_window    (cfg_select_window),
        .push_valid    (push_valid),
        .push_value    (mean_reg),
        .window        (window),
        .window_current(window_current),
        .window_next   (window_next),
        .sel_valid     (sel_valid),
        .sel_value     (sel_value)
    );

    // Scale the round trip by epsilon / 2^41, floored
    assign rate_term = {
        {(IW + `ATW_RATE_SHIFT - `ATW_MUL_P_W) {product_reg[`ATW_MUL_P_W-1]}},
        product_reg[`ATW_MUL_P_W-1:`ATW_RATE_SHIFT]
    };

    // Sequence one exchange
    always @(*) begin : job_next
        state_next      = state_reg;
        port_next       = port_reg;
        epoch_next      = epoch_reg;
        t1_next         = t1_reg;
        t2_next         = t2_reg;
        t2_corr_next    = t2_corr_reg;
        t3_next         = t3_reg;
        t3_corr_next    = t3_corr_reg;
        t4_next         = t4_reg;
        two_step_next   = two_step_reg;
        parts_a_next    = parts_a_reg;
        parts_b_next    = parts_b_reg;
        sec_ns_a_next   = sec_ns_a_reg;
        sec_ns_b_next   = sec_ns_b_reg;
        corr_diff_next  = corr_diff_reg;
        ivl_a_next      = ivl_a_reg;
        ivl_b_next      = ivl_b_reg;
        diff_next       = diff_reg;
        product_next    = product_reg;
        mean_next       = mean_reg;
        chosen_next     = chosen_reg;
        delta_next      = delta_reg;
        spread_next     = spread_reg;
        reject_next     = reject_reg;
        spread_far_next = spread_far_reg;
        mul_valid_next  = mul_valid_reg;
        mul_a_next      = mul_a_reg;
        mul_b_next      = mul_b_reg;
        mul_tag_next    = mul_tag_reg;

        if (mul_valid_reg && mul_req_ready) begin
            mul_valid_next = 1'b0;
        end

        // Unpack the exchange words, a one-step responder gives t3 from t2
        if (exchange_return) begin
            case (exchange_return_index)
                2'd0: begin
                    t1_next = exchange_data[TW-1:0];
                end
                2'd1: begin
                    t4_next       = exchange_data[TW-1:0];
                    t2_next       = exchange_data[TW+:WW];
                    two_step_next = exchange_data[TW+WW+CW];
                    t2_corr_next  = exchange_data[TW+WW+CW] ? exchange_data[TW+WW+:CW] : {CW{1'b0}};
                    t3_next       = exchange_data[TW+:WW];
                    t3_corr_next  = exchange_data[TW+WW+:CW];
                end
                default: begin
                    if (two_step_reg) begin
                        t3_next      = exchange_data[WW-1:0];
                        t3_corr_next = exchange_data[WW+:CW];
                    end
                end
            endcase
        end

        case (state_reg)
            C_IDLE: begin
                if (pend_any) begin
                    port_next  = pend_pick;
                    epoch_next = epoch_of(pend_pick);
                    state_next = C_FETCH;
                end
            end

            // Wait for the exchange words and the result record
            C_FETCH: begin
                if (mem_ready) begin
                    state_next = done_pend[port_reg] ? C_PARTS : C_IDLE;
                end
            end

            // Split t4 - t1 and t3 - t2
            C_PARTS: begin
                parts_a_next = time_parts(
                    t4_reg[`ATW_TS_SEC],
                    {
                        2'b00, t4_reg[`ATW_TS_NS]
                    },
                    t4_reg[`ATW_TS_FRAC],
                    t1_reg[`ATW_TS_SEC],
                    {
                        2'b00, t1_reg[`ATW_TS_NS]
                    },
                    t1_reg[`ATW_TS_FRAC]
                );
                parts_b_next = time_parts(
                    t3_reg[`ATW_WTS_SEC],
                    t3_reg[`ATW_WTS_NS],
                    16'd0,
                    t2_reg[`ATW_WTS_SEC],
                    t2_reg[`ATW_WTS_NS],
                    16'd0
                );
                corr_diff_next = widen_corr(t3_corr_reg) - widen_corr(t2_corr_reg);
                state_next = C_SECONDS;
            end

            C_SECONDS, C_NRR_SECONDS: begin
                sec_ns_a_next = seconds_ns(parts_a_reg);
                sec_ns_b_next = seconds_ns(parts_b_reg);
                state_next    = (state_reg == C_SECONDS) ? C_IVL : C_NRR_IVL;
            end

            C_IVL: begin
                ivl_a_next = join_parts(sec_ns_a_reg, parts_a_reg);
                ivl_b_next = join_parts(sec_ns_b_reg, parts_b_reg);
                state_next = C_CORR;
            end

            C_CORR: begin
                ivl_b_next = ivl_b_reg + corr_diff_reg;
                state_next = C_MUL_REQ;
            end

            // Scale the round trip by the neighbor rate ratio
            C_MUL_REQ: begin
                diff_next = ivl_a_reg - ivl_b_reg;
                if (!mul_valid_reg) begin
                    mul_valid_next = 1'b1;
                    mul_a_next     = ivl_a_reg[`ATW_MUL_A_W-1:0];
                    mul_b_next     = job_nrr;
                    mul_tag_next   = {1'b0, epoch_reg, port_wide};
                    state_next     = C_MUL_WAIT;
                end
            end

            C_MUL_WAIT: begin
                if (mul_rsp_valid && (mul_rsp_tag == mul_tag_reg)) begin
                    product_next = mul_rsp_product;
                    state_next   = C_MEAN;
                end
            end

            C_MEAN: begin
                mean_next  = (diff_reg + rate_term) >>> 1;
                state_next = C_SEL_PUSH;
            end

            C_SEL_PUSH: begin
                state_next = C_SEL_WAIT;
            end

            C_SEL_WAIT: begin
                if (sel_valid) begin
                    chosen_next = sel_value;
                    state_next  = C_CHECK;
                end
            end

            C_CHECK: begin
                delta_next  = chosen_reg - job_delay;
                spread_next = mean_reg - chosen_reg;
                state_next  = C_COMPARE;
            end

            C_COMPARE: begin
                reject_next = (cfg_gate != 32'd0) && job_delay_valid
                    && ((delta_reg > gate_limit) || (delta_reg < -gate_limit));
                spread_far_next = (cfg_gate != 32'd0)
                    && ((spread_reg > gate_limit) || (spread_reg < -gate_limit));
                state_next = C_GATE;
            end

            C_GATE: begin
                state_next = C_IDLE;
                if (job_live && !job_held && !spread_far_reg && job_ref_valid) begin
                    state_next = C_NRR_PARTS;
                end
            end

            // Split t3[n] - t3[0] and t4[n] - t4[0]
            C_NRR_PARTS: begin
                parts_a_next = time_parts(
                    t3_reg[`ATW_WTS_SEC],
                    t3_reg[`ATW_WTS_NS],
                    16'd0,
                    job_ref_t3[`ATW_WTS_SEC],
                    job_ref_t3[`ATW_WTS_NS],
                    16'd0
                );
                parts_b_next = time_parts(
                    t4_reg[`ATW_TS_SEC],
                    {
                        2'b00, t4_reg[`ATW_TS_NS]
                    },
                    t4_reg[`ATW_TS_FRAC],
                    job_ref_t4[`ATW_TS_SEC],
                    {
                        2'b00, job_ref_t4[`ATW_TS_NS]
                    },
                    job_ref_t4[`ATW_TS_FRAC]
                );
                corr_diff_next = widen_corr(t3_corr_reg) - widen_corr(job_ref_t3_corr);
                state_next = C_NRR_SECONDS;
            end

            C_NRR_IVL: begin
                ivl_a_next = join_parts(sec_ns_a_reg, parts_a_reg);
                ivl_b_next = join_parts(sec_ns_b_reg, parts_b_reg);
                state_next = C_NRR_CORR;
            end

            C_NRR_CORR: begin
                ivl_a_next = ivl_a_reg + corr_diff_reg;
                state_next = C_NRR_FIT;
            end

            C_NRR_FIT: begin
                diff_next  = ivl_a_reg - ivl_b_reg;
                state_next = C_DIV_REQ;
            end

            C_DIV_REQ: begin
                state_next = C_IDLE;
            end

            default: begin
                state_next = C_IDLE;
            end
        endcase
    end

    // Reject a ratio that does not fit or a reference interval out of range
    assign rate_fit = !ivl_b_reg[IW-1] && (ivl_b_reg[IW-1:8] != 56'd0) && (ivl_b_reg[IW-1:56] == 8'd0)
        && ((diff_reg[IW-1:46] == 18'd0) || ((&diff_reg[IW-1:46]) && (diff_reg[45:0] != 46'd0)));

    // Queue epsilon = (dt3 - dt4) x 2^41 / dt4 with dt4 taken in 2^-8 ns
    assign divide_load = (state_reg == C_DIV_REQ) && job_live && rate_fit;

    atw_pdelay_store #(
        .NUM_PORTS   (NP),
        .PORT_INDEX_W(PORT_INDEX_W),
        .REFERENCE_W (REFERENCE_W)
    ) u_store (
        .clk                (clk),
        .rst_n              (rst_n),
        .port_rst           (port_rst),
        .port_epoch         (port_epoch),
        .cfg_nrr_window     (cfg_nrr_window),
        .cfg_gate_limit     (cfg_gate_limit),
        .job_port           (port_reg),
        .job_gate           ((state_reg == C_GATE) && job_live),
        .job_reject         (reject_reg),
        .job_spread_far     (spread_far_reg),
        .job_chosen         (chosen_reg),
        .job_ref_step       (state_reg == C_NRR_PARTS),
        .job_t3             (t3_reg),
        .job_t3_corr        (t3_corr_reg),
        .job_t4             (t4_reg),
        .divide_written     (divide_written),
        .divide_written_port(divide_written_port),
        .divide_read        (divide_read),
        .divide_read_port   (divide_read_port),
        .divide_read_grant  (divide_read_grant),
        .divide_read_valid  (divide_read_valid),
        .divide_read_data   (divide_read_data),
        .job_held           (job_held),
        .job_delay_valid    (job_delay_valid),
        .job_delay          (job_delay),
        .job_nrr            (job_nrr),
        .job_ref_valid      (job_ref_valid),
        .job_ref_t3         (job_ref_t3),
        .job_ref_t3_corr    (job_ref_t3_corr),
        .job_ref_t4         (job_ref_t4),
        .reference          (reference),
        .reference_load     (reference_load),
        .reference_next     (reference_next),
        .div_req_valid      (div_req_valid),
        .div_req_ready      (div_req_ready),
        .div_req_num        (div_req_num),
        .div_req_den        (div_req_den),
        .div_req_tag        (div_req_tag),
        .div_rsp_valid      (div_rsp_valid),
        .div_rsp_quot       (div_rsp_quot),
        .div_rsp_ovf        (div_rsp_ovf),
        .div_rsp_tag        (div_rsp_tag),
        .delay_valid        (delay_valid),
        .nrr_valid          (nrr_valid),
        .delay_value        (delay_value),
        .nrr_value          (nrr_value),
        .gate_count         (gate_count),
        .outlier_inc        (outlier_inc)
    );

    // Control registers
    always @(posedge clk) begin : control_registers
        if (!rst_n) begin
            state_reg     <= C_IDLE;
            port_reg      <= {PORT_INDEX_W{1'b0}};
            epoch_reg     <= {EW{1'b0}};
            moved_reg     <= 1'b0;
            mul_valid_reg <= 1'b0;
        end else begin
            state_reg     <= state_next;
            port_reg      <= port_next;
            epoch_reg     <= epoch_next;
            mul_valid_reg <= mul_valid_next;

            // Keep every port reset of the job, because the divider wait
            // outlasts sixteen reset pulses and the epoch would match again
            if (state_reg == C_IDLE) begin
                moved_reg <= port_rst[port_next];
            end else begin
                moved_reg <= moved_reg || port_rst[port_reg];
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        t1_reg         <= t1_next;
        t2_reg         <= t2_next;
        t2_corr_reg    <= t2_corr_next;
        t3_reg         <= t3_next;
        t3_corr_reg    <= t3_corr_next;
        t4_reg         <= t4_next;
        two_step_reg   <= two_step_next;
        parts_a_reg    <= parts_a_next;
        parts_b_reg    <= parts_b_next;
        sec_ns_a_reg   <= sec_ns_a_next;
        sec_ns_b_reg   <= sec_ns_b_next;
        corr_diff_reg  <= corr_diff_next;
        ivl_a_reg      <= ivl_a_next;
        ivl_b_reg      <= ivl_b_next;
        diff_reg       <= diff_next;
        product_reg    <= product_next;
        mean_reg       <= mean_next;
        chosen_reg     <= chosen_next;
        delta_reg      <= delta_next;
        spread_reg     <= spread_next;
        reject_reg     <= reject_next;
        spread_far_reg <= spread_far_next;
        mul_a_reg      <= mul_a_next;
        mul_b_reg      <= mul_b_next;
        mul_tag_reg    <= mul_tag_next;
    end

    assign mul_req_valid = mul_valid_reg;
    assign mul_req_a     = mul_a_reg;
    assign mul_req_b     = mul_b_reg;
    assign mul_req_tag   = mul_tag_reg;

endmodule
