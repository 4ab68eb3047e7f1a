// Atwater-PTP sync pair and relay arithmetic

`include "atw_defs.vh"

module atw_sync_calc #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter DOM_INDEX_W  = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1,
    parameter TLV_W        = 144
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [ NUM_PORTS*`ATW_IVL_W-1:0] link_delay,
    input wire [NUM_PORTS*`ATW_RATE_W-1:0] nrr,

    // Steps of the sequencer, at most one per cycle
    input wire                    load,
    input wire [ `ATW_BODY_W-1:0] load_body,
    input wire [  `ATW_IVL_W-1:0] load_fu_corr,
    input wire                    step_up,
    input wire                    step_rate,
    input wire                    step_link,
    input wire                    step_sum,
    input wire                    step_total,
    input wire                    step_parts,
    input wire                    step_span,
    input wire                    step_resid,
    input wire                    step_relay,
    input wire [PORT_INDEX_W-1:0] job_port,
    input wire [ DOM_INDEX_W-1:0] job_dom,
    input wire [`ATW_EPOCH_W-1:0] job_epoch,

    // Operands of the job domain and entry
    input wire [ `ATW_IVL_W-1:0] pend_corr,
    input wire [  `ATW_TS_W-1:0] pend_t_local,
    input wire [  `ATW_TS_W-1:0] pend_t_dom,
    input wire [  `ATW_TS_W-1:0] rly_ts,
    input wire [  `ATW_TS_W-1:0] rly_ref,
    input wire [ `ATW_IVL_W-1:0] rly_corr,
    input wire [`ATW_RATE_W-1:0] rly_rate,

    output wire                        mul_free,
    output wire                        mul_done,
    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag,

    output wire [`ATW_RATE_W-1:0] rate,
    output wire [ `ATW_WTS_W-1:0] origin,
    output wire [ `ATW_IVL_W-1:0] corr_sum,
    output wire [      TLV_W-1:0] tlv,
    output wire [  `ATW_TS_W-1:0] upstream_tx,
    output wire [`ATW_TIME_W-1:0] offset,
    output wire                   offset_fit,
    output wire [ `ATW_IVL_W-1:0] relay_corr
);

    `include "atw_time_fn.vh"

    localparam DIW = DOM_INDEX_W;
    localparam DOMW = `ATW_DOM_W;
    localparam TW = `ATW_TS_W;
    localparam IW = `ATW_IVL_W;
    localparam RTW = `ATW_RATE_W;
    localparam BW = `ATW_BODY_W;
    localparam SHIFT = `ATW_RATE_SHIFT;

    // Multiply tags
    localparam [1:0] TAG_PAIR = 2'b01;
    localparam [1:0] TAG_RELAY = 2'b10;

    // Pair datapath
    reg        [              BW-1:0] body_reg;
    reg        [              BW-1:0] body_next;
    reg        [              IW-1:0] fu_corr_reg;
    reg        [              IW-1:0] fu_corr_next;
    reg signed [              IW-1:0] delay_reg;
    reg signed [              IW-1:0] delay_next;
    reg        [             RTW-1:0] nrr_reg;
    reg        [             RTW-1:0] nrr_next;
    reg signed [              IW-1:0] delay_nrr_reg;
    reg signed [              IW-1:0] delay_nrr_next;
    reg        [             RTW-1:0] rate_reg;
    reg        [             RTW-1:0] rate_next;
    reg signed [              IW-1:0] product_reg;
    reg signed [              IW-1:0] product_next;
    reg signed [              IW-1:0] corr_sum_reg;
    reg signed [              IW-1:0] corr_sum_next;
    reg signed [              IW-1:0] link_sum_reg;
    reg signed [              IW-1:0] link_sum_next;
    reg signed [              IW-1:0] total_corr_reg;
    reg signed [              IW-1:0] total_corr_next;
    reg        [      `ATW_SEC_W-1:0] ref_sec_reg;
    reg        [      `ATW_SEC_W-1:0] ref_sec_next;
    reg signed [                49:0] ref_ns_reg;
    reg signed [                49:0] ref_ns_next;
    reg        [                15:0] ref_frac_reg;
    reg        [                15:0] ref_frac_next;
    reg        [              TW-1:0] ref_reg;
    reg        [              TW-1:0] ref_next;

    // Relay datapath
    reg        [    `ATW_PARTS_W-1:0] parts_reg;
    reg        [    `ATW_PARTS_W-1:0] parts_next;
    reg signed [                47:0] span_ns_reg;
    reg signed [                47:0] span_ns_next;
    reg        [                16:0] span_frac_reg;
    reg        [                16:0] span_frac_next;
    reg signed [              IW-1:0] resid_reg;
    reg signed [              IW-1:0] resid_next;
    reg signed [              IW-1:0] relay_base_reg;
    reg signed [              IW-1:0] relay_base_next;

    // Multiplier request
    reg                               mul_valid_reg;
    reg                               mul_valid_next;
    reg        [    `ATW_MUL_A_W-1:0] mul_a_reg;
    reg        [    `ATW_MUL_A_W-1:0] mul_a_next;
    reg        [    `ATW_MUL_B_W-1:0] mul_b_reg;
    reg        [    `ATW_MUL_B_W-1:0] mul_b_next;
    reg        [`ATW_ARITH_TAG_W-1:0] mul_tag_reg;
    reg        [`ATW_ARITH_TAG_W-1:0] mul_tag_next;

    wire       [             RTW-1:0] csro;

    // Product x 2^-41, sign extended to an interval
    function automatic signed [IW-1:0] scaled;
        /* verilator lint_off UNUSEDSIGNAL */
        input [`ATW_MUL_P_W-1:0] product;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            scaled = {
                {(IW + SHIFT - `ATW_MUL_P_W) {product[`ATW_MUL_P_W-1]}},
                product[`ATW_MUL_P_W-1:SHIFT]
            };
        end
    endfunction

    // Saturate a 64-bit rate sum to the 32-bit rate format
    function automatic [RTW-1:0] rate_clamp;
        input signed [IW-1:0] value;
        begin
            if (!value[IW-1] && (|value[IW-2:RTW-1])) begin
                rate_clamp = {1'b0, {(RTW - 1) {1'b1}}};
            end else if (value[IW-1] && !(&value[IW-2:RTW-1])) begin
                rate_clamp = {1'b1, {(RTW - 1) {1'b0}}};
            end else begin
                rate_clamp = value[RTW-1:0];
            end
        end
    endfunction

    assign csro     = body_reg[`ATW_B_CSRO];
    assign mul_done = mul_rsp_valid && (mul_rsp_tag == mul_tag_reg);
    assign mul_free = !mul_valid_reg;

    // Pair: rateRatio, link delays, corrections and upstreamTxTime
    always @(*) begin : pair_next
        body_next       = body_reg;
        fu_corr_next    = fu_corr_reg;
        delay_next      = delay_reg;
        nrr_next        = nrr_reg;
        delay_nrr_next  = delay_nrr_reg;
        rate_next       = rate_reg;
        product_next    = product_reg;
        corr_sum_next   = corr_sum_reg;
        link_sum_next   = link_sum_reg;
        total_corr_next = total_corr_reg;
        ref_sec_next    = ref_sec_reg;
        ref_ns_next     = ref_ns_reg;
        ref_frac_next   = ref_frac_reg;
        ref_next        = ref_reg;

        if (load) begin
            body_next    = load_body;
            fu_corr_next = load_fu_corr;
        end

        if (mul_done) begin
            product_next = scaled(mul_rsp_product);
        end

        // meanLinkDelay and neighborRateRatio of the slave port
        if (step_up) begin
            delay_next = link_delay[job_port*IW+:IW];
            nrr_next   = nrr[job_port*RTW+:RTW];
        end

        // meanLinkDelay / neighborRateRatio to first order
        if (step_rate) begin
            delay_nrr_next = delay_reg - product_reg;
        end

        // rateRatio = (1 + c)(1 + n) - 1 = c + n + c x n
        if (step_link) begin
            rate_next = rate_clamp(
                $signed(
                    {{(IW - RTW) {csro[RTW-1]}}, csro}
                ) + $signed(
                    {{(IW - RTW) {nrr_reg[RTW-1]}}, nrr_reg}) + product_reg
            );
        end

        // Link delay in grandmaster time, and the upstream departure in LocalClock
        if (step_sum) begin
            corr_sum_next = pend_corr + fu_corr_reg;
            link_sum_next = delay_reg + product_reg;
            ref_sec_next = pend_t_local[`ATW_TS_SEC];
            ref_frac_next = pend_t_local[`ATW_TS_FRAC] - delay_nrr_reg[15:0];
            ref_ns_next = $signed({20'd0, pend_t_local[`ATW_TS_NS]}) -
                $signed({{2{delay_nrr_reg[IW-1]}}, delay_nrr_reg[IW-1:16]}) -
                $signed({49'd0, (pend_t_local[`ATW_TS_FRAC] < delay_nrr_reg[15:0])});
        end

        // Bring upstreamTxTime back into one second
        if (step_total) begin
            total_corr_next = corr_sum_reg + link_sum_reg;
            if (ref_ns_reg < 50'sd0) begin
                ref_next = {ref_sec_reg - 48'd1, ref_ns_reg[29:0] + `ATW_NS_PER_SEC, ref_frac_reg};
            end else if (ref_ns_reg >= 50'sd1000000000) begin
                ref_next = {ref_sec_reg + 48'd1, ref_ns_reg[29:0] - `ATW_NS_PER_SEC, ref_frac_reg};
            end else begin
                ref_next = {ref_sec_reg, ref_ns_reg[29:0], ref_frac_reg};
            end
        end
    end

    // Relay: egress minus upstreamTxTime, in three stages
    always @(*) begin : relay_next
        parts_next      = parts_reg;
        span_ns_next    = span_ns_reg;
        span_frac_next  = span_frac_reg;
        resid_next      = resid_reg;
        relay_base_next = relay_base_reg;

        if (step_parts) begin
            parts_next = time_parts(
                rly_ts[`ATW_TS_SEC],
                {
                    2'b00, rly_ts[`ATW_TS_NS]
                },
                rly_ts[`ATW_TS_FRAC],
                rly_ref[`ATW_TS_SEC],
                {
                    2'b00, rly_ref[`ATW_TS_NS]
                },
                rly_ref[`ATW_TS_FRAC]
            );
        end

        if (step_span) begin
            span_ns_next = $signed(parts_reg[61:50]) * 48'sd1000000000 +
                $signed({{15{parts_reg[49]}}, parts_reg[49:17]});
            span_frac_next = parts_reg[16:0];
        end

        if (step_resid) begin
            resid_next = ({{16{span_ns_reg[47]}}, span_ns_reg} <<< 16)
                       + {{47{span_frac_reg[16]}}, span_frac_reg};
        end

        if (step_relay) begin
            relay_base_next = rly_corr + resid_reg;
        end
    end

    // Issue a multiply once the previous one has been accepted
    always @(*) begin : mul_next
        mul_valid_next = mul_valid_reg && !mul_req_ready;
        mul_a_next     = mul_a_reg;
        mul_b_next     = mul_b_reg;
        mul_tag_next   = mul_tag_reg;
        if (!mul_valid_reg && (step_up || step_rate || step_link || step_relay)) begin
            mul_valid_next = 1'b1;
            mul_tag_next = {
                step_relay ? TAG_RELAY : TAG_PAIR, job_epoch, {(DOMW - DIW) {1'b0}}, job_dom
            };
        end
        if (!mul_valid_reg && step_up) begin
            mul_a_next = link_delay[job_port*IW+:`ATW_MUL_A_W];
            mul_b_next = nrr[job_port*RTW+:RTW];
        end
        if (!mul_valid_reg && step_rate) begin
            mul_a_next = {{(`ATW_MUL_A_W - RTW) {csro[RTW-1]}}, csro};
            mul_b_next = nrr_reg;
        end
        if (!mul_valid_reg && step_link) begin
            mul_a_next = delay_reg[`ATW_MUL_A_W-1:0];
            mul_b_next = csro;
        end
        if (!mul_valid_reg && step_relay) begin
            mul_a_next = resid_reg[`ATW_MUL_A_W-1:0];
            mul_b_next = rly_rate;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            mul_valid_reg <= 1'b0;
            mul_tag_reg   <= {`ATW_ARITH_TAG_W{1'b0}};
        end else begin
            mul_valid_reg <= mul_valid_next;
            mul_tag_reg   <= mul_tag_next;
        end
    end

    // Datapath without reset, every value is written before it is used
    always @(posedge clk) begin
        body_reg       <= body_next;
        fu_corr_reg    <= fu_corr_next;
        delay_reg      <= delay_next;
        nrr_reg        <= nrr_next;
        delay_nrr_reg  <= delay_nrr_next;
        rate_reg       <= rate_next;
        product_reg    <= product_next;
        corr_sum_reg   <= corr_sum_next;
        link_sum_reg   <= link_sum_next;
        total_corr_reg <= total_corr_next;
        ref_sec_reg    <= ref_sec_next;
        ref_ns_reg     <= ref_ns_next;
        ref_frac_reg   <= ref_frac_next;
        ref_reg        <= ref_next;
        parts_reg      <= parts_next;
        span_ns_reg    <= span_ns_next;
        span_frac_reg  <= span_frac_next;
        resid_reg      <= resid_next;
        relay_base_reg <= relay_base_next;
        mul_a_reg      <= mul_a_next;
        mul_b_reg      <= mul_b_next;
    end

    // Offset sample arithmetic, two stages
    atw_sync_offset u_offset (
        .clk       (clk),
        .ingress   (pend_t_dom),
        .origin    (body_reg[`ATW_B_ORIGIN]),
        .correction(total_corr_reg),
        .offset    (offset),
        .fit       (offset_fit)
    );

    assign mul_req_valid = mul_valid_reg;
    assign mul_req_a     = mul_a_reg;
    assign mul_req_b     = mul_b_reg;
    assign mul_req_tag   = mul_tag_reg;
    assign rate          = rate_reg;
    assign origin        = body_reg[`ATW_B_ORIGIN];
    assign corr_sum      = corr_sum_reg;
    assign tlv           = body_reg[BW-1:BW-TLV_W];
    assign upstream_tx   = ref_reg;
    assign relay_corr    = relay_base_reg + product_reg;

endmodule
