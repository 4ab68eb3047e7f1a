// Atwater-PTP peer delay responder

`include "atw_defs.vh"

module atw_pdelay_resp #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CNT      = 10,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter WORD_W       = 256
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS-1:0] cfg_one_step,

    // Decoded item
    input wire [ PORT_INDEX_W-1:0] item_port,
    input wire [ `ATW_EPOCH_W-1:0] item_epoch,
    input wire                     rec_take,
    input wire                     rec_live,
    input wire                     rec_is_resp,
    input wire [              3:0] rec_slot,
    input wire [             15:0] rec_seq,
    input wire [    `ATW_TS_W-1:0] rec_ts,
    input wire [    NUM_PORTS-1:0] init_rec_hit,
    input wire                     desc_take,
    input wire [              3:0] desc_type,
    input wire [             15:0] desc_seq,
    input wire [`ATW_PORTID_W-1:0] desc_src_id,
    input wire [    `ATW_TS_W-1:0] desc_ts,

    // TX requests per port
    output wire [             NUM_PORTS-1:0] m_resp_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] m_resp_data,
    input  wire [             NUM_PORTS-1:0] m_resp_ready,
    output wire [             NUM_PORTS-1:0] m_rfu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] m_rfu_data,
    input  wire [             NUM_PORTS-1:0] m_rfu_ready,

    // Follow_Up word to the state memory and its read for the body
    output reg                     rfu_write,
    output reg  [      WORD_W-1:0] rfu_write_data,
    output wire [   NUM_PORTS-1:0] rfu_word_valid,
    output wire                    body_read,
    output wire [PORT_INDEX_W-1:0] body_read_port,
    input  wire                    body_read_grant,
    input  wire [      WORD_W-1:0] body_read_data,

    // Bodies to the ports
    output wire                   m_body_valid,
    output wire [`ATW_PORT_W-1:0] m_body_port,
    output wire [ `ATW_BWR_W-1:0] m_body_data,
    input  wire                   m_body_ready,

    output wire [NUM_PORTS*NUM_CNT-1:0] count_inc
);

    localparam NP = NUM_PORTS;
    localparam EW = `ATW_EPOCH_W;
    localparam QW = `ATW_TXREQ_W;
    localparam TW = `ATW_TS_W;
    localparam WW = `ATW_WTS_W;
    localparam IDW = `ATW_PORTID_W;
    localparam PW = PORT_INDEX_W;
    localparam [2:0] LINE_RESP = `ATW_TXQ_PD_RESP;
    localparam [2:0] LINE_RFU = `ATW_TXQ_PD_RFU;

    // Counters
    localparam CNT_RX_REQ = 5;
    localparam CNT_TX_RESP = 6;
    localparam CNT_REC_MISMATCH = 8;
    localparam CNT_REQ_REPEAT = 9;

    // Pdelay_Resp per port
    reg  [           NP-1:0] rsp_wait_reg;
    reg  [           NP-1:0] rsp_wait_next;
    reg  [           NP-1:0] rsp_answered_reg;
    reg  [           NP-1:0] rsp_answered_next;
    reg  [           NP-1:0] rsp_one_step_reg;
    reg  [           NP-1:0] rsp_one_step_next;
    reg  [             15:0] rsp_seq_reg       [0:NP-1];
    reg  [             15:0] rsp_seq_next      [0:NP-1];
    reg  [              3:0] rsp_slot_reg      [0:NP-1];
    reg  [              3:0] rsp_slot_next     [0:NP-1];
    reg  [          IDW-1:0] rsp_req_id_reg    [0:NP-1];
    reg  [          IDW-1:0] rsp_req_id_next   [0:NP-1];
    reg  [           TW-1:0] rsp_ts_reg        [0:NP-1];
    reg  [           TW-1:0] rsp_ts_next       [0:NP-1];
    reg  [           EW-1:0] rsp_epoch_reg     [0:NP-1];
    reg  [           EW-1:0] rsp_epoch_next    [0:NP-1];

    // Pdelay_Resp_Follow_Up per port
    reg  [             15:0] rfu_seq_reg       [0:NP-1];
    reg  [             15:0] rfu_seq_next      [0:NP-1];
    reg  [              3:0] rfu_slot_reg      [0:NP-1];
    reg  [              3:0] rfu_slot_next     [0:NP-1];
    reg  [           NP-1:0] rfu_word_reg;
    reg  [           NP-1:0] rfu_word_next;
    reg  [           EW-1:0] rfu_epoch_reg     [0:NP-1];
    reg  [           EW-1:0] rfu_epoch_next    [0:NP-1];

    // Request valid flags and events
    reg  [           NP-1:0] resp_valid_reg;
    reg  [           NP-1:0] resp_valid_next;
    reg  [           NP-1:0] rfu_valid_reg;
    reg  [           NP-1:0] rfu_valid_next;
    reg  [   NP*NUM_CNT-1:0] count_reg;
    reg  [   NP*NUM_CNT-1:0] count_next;

    // Bodies still to be written, Pdelay_Resp first
    reg  [         2*NP-1:0] body_due_reg;
    reg  [         2*NP-1:0] body_due_next;
    wire                     body_busy;
    wire                     body_found;
    wire [ $clog2(2*NP)-1:0] body_pick;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [ $clog2(2*NP)-1:0] body_entry;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [           PW-1:0] body_port;
    wire                     body_rfu;
    wire [        NP*WW-1:0] resp_body_all;
    wire [        NP*64-1:0] resp_corr_all;
    wire [           PW-1:0] stage_port;
    wire                     resp_load;
    reg                      fetch_reg;
    reg  [           PW-1:0] fetch_port_reg;
    wire [           TW-1:0] fetch_ts;
    wire [          IDW-1:0] fetch_req_id;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [WORD_W-IDW-TW-1:0] body_read_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [  `ATW_BODY_W-1:0] body;
    reg  [             63:0] body_corr;

    // Next state of every port
    always @(*) begin : port_next
        integer p;
        reg     item_here;
        reg     rec_match;
        reg     one_step_rec;

        count_next        = {NP * NUM_CNT{1'b0}};
        rfu_word_next     = rfu_word_reg;
        rsp_wait_next     = rsp_wait_reg;
        rsp_answered_next = rsp_answered_reg;
        rsp_one_step_next = rsp_one_step_reg;
        resp_valid_next   = resp_valid_reg;
        rfu_valid_next    = rfu_valid_reg;
        body_due_next     = body_due_reg;

        // Hand the picked body to the writer, a Follow_Up body once its read is granted
        if (resp_load || body_read_grant) begin
            body_due_next[body_pick] = 1'b0;
        end

        for (p = 0; p < NP; p = p + 1) begin
            rsp_seq_next[p] = rsp_seq_reg[p];
            rsp_slot_next[p] = rsp_slot_reg[p];
            rsp_req_id_next[p] = rsp_req_id_reg[p];
            rsp_ts_next[p] = rsp_ts_reg[p];
            rsp_epoch_next[p] = rsp_epoch_reg[p];
            rfu_seq_next[p] = rfu_seq_reg[p];
            rfu_slot_next[p] = rfu_slot_reg[p];
            rfu_epoch_next[p] = rfu_epoch_reg[p];

            item_here = (item_port == p[PORT_INDEX_W-1:0]);
            rec_match = rec_live && rec_is_resp && (rec_slot == rsp_slot_reg[p])
                && (rec_seq == rsp_seq_reg[p]);

            // A one-step Pdelay_Resp needs no record, so one that comes is dropped uncounted
            one_step_rec = rec_match && rsp_one_step_reg[p];

            // Drop requests once taken
            if (resp_valid_reg[p] && m_resp_ready[p]) begin
                resp_valid_next[p]                = 1'b0;
                count_next[p*NUM_CNT+CNT_TX_RESP] = 1'b1;
            end
            if (rfu_valid_reg[p] && m_rfu_ready[p]) begin
                rfu_valid_next[p] = 1'b0;
            end

            // Record of a two-step Pdelay_Resp
            if (rec_take && item_here && !init_rec_hit[p]) begin
                if (rec_match && rsp_wait_reg[p]) begin
                    rsp_wait_next[p] = 1'b0;
                    if (!rfu_valid_reg[p]) begin
                        rfu_valid_next[p]   = 1'b1;
                        body_due_next[NP+p] = 1'b1;
                        rfu_seq_next[p]     = rsp_seq_reg[p];
                        rfu_slot_next[p]    = rsp_slot_reg[p];
                        rfu_epoch_next[p]   = item_epoch;
                        rfu_word_next[p]    = 1'b1;
                    end
                end else if (!one_step_rec) begin
                    count_next[p*NUM_CNT+CNT_REC_MISMATCH] = 1'b1;
                end
            end

            // Answer a Pdelay_Req
            if (desc_take && item_here && (desc_type == `ATW_MSG_PDELAY_REQ)) begin
                count_next[p*NUM_CNT+CNT_RX_REQ] = 1'b1;
                if (rsp_answered_reg[p] && (desc_seq == rsp_seq_reg[p])
                    && (desc_src_id == rsp_req_id_reg[p])) begin
                    count_next[p*NUM_CNT+CNT_REQ_REPEAT] = 1'b1;
                end else if (!resp_valid_reg[p]) begin
                    rsp_answered_next[p] = 1'b1;
                    rsp_wait_next[p]     = !cfg_one_step[p];
                    rsp_one_step_next[p] = cfg_one_step[p];
                    rsp_seq_next[p]      = desc_seq;
                    rsp_slot_next[p]     = rsp_slot_reg[p] + 4'd1;
                    rsp_req_id_next[p]   = desc_src_id;
                    rsp_ts_next[p]       = desc_ts;
                    rsp_epoch_next[p]    = item_epoch;
                    resp_valid_next[p]   = 1'b1;
                    body_due_next[p]     = 1'b1;
                end
            end

            // Clear a port held in reset
            if (port_rst[p]) begin
                rsp_wait_next[p]     = 1'b0;
                rsp_answered_next[p] = 1'b0;
                resp_valid_next[p]   = 1'b0;
                rfu_valid_next[p]    = 1'b0;
                body_due_next[p]     = 1'b0;
                body_due_next[NP+p]  = 1'b0;
                rfu_word_next[p]     = 1'b0;
            end
        end
    end

    // Write the Follow_Up word of the port whose record came. Kept apart from
    // the port state, which waits on the grant of the body read.
    always @(*) begin
        rfu_write = rec_take && rec_live && rec_is_resp && !init_rec_hit[item_port]
            && (rec_slot == rsp_slot_reg[item_port]) && (rec_seq == rsp_seq_reg[item_port])
            && rsp_wait_reg[item_port] && !rfu_valid_reg[item_port];
        rfu_write_data = {WORD_W{1'b0}};
        rfu_write_data[IDW+TW-1:0] = {rsp_req_id_reg[item_port], rec_ts};
    end

    // Control registers
    always @(posedge clk) begin : control_registers
        integer p;

        if (!rst_n) begin
            rsp_wait_reg     <= {NP{1'b0}};
            rsp_answered_reg <= {NP{1'b0}};
            rsp_one_step_reg <= {NP{1'b0}};
            resp_valid_reg   <= {NP{1'b0}};
            rfu_valid_reg    <= {NP{1'b0}};
            body_due_reg     <= {2 * NP{1'b0}};
            count_reg        <= {NP * NUM_CNT{1'b0}};
            rfu_word_reg     <= {NP{1'b0}};
            fetch_reg        <= 1'b0;
            for (p = 0; p < NP; p = p + 1) begin
                rsp_slot_reg[p] <= 4'd0;
            end
        end else begin
            rsp_wait_reg     <= rsp_wait_next;
            rsp_answered_reg <= rsp_answered_next;
            rsp_one_step_reg <= rsp_one_step_next;
            resp_valid_reg   <= resp_valid_next;
            rfu_valid_reg    <= rfu_valid_next;
            body_due_reg     <= body_due_next;
            count_reg        <= count_next;
            rfu_word_reg     <= rfu_word_next;
            fetch_reg        <= body_read_grant;
            for (p = 0; p < NP; p = p + 1) begin
                rsp_slot_reg[p] <= rsp_slot_next[p];
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            rsp_seq_reg[p]    <= rsp_seq_next[p];
            rsp_req_id_reg[p] <= rsp_req_id_next[p];
            rsp_ts_reg[p]     <= rsp_ts_next[p];
            rsp_epoch_reg[p]  <= rsp_epoch_next[p];
            rfu_seq_reg[p]    <= rfu_seq_next[p];
            rfu_slot_reg[p]   <= rfu_slot_next[p];
            rfu_epoch_reg[p]  <= rfu_epoch_next[p];
        end
    end

    // Build the requests from the stored fields
    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_port
            wire [TW-1:0] rsp_ts;
            wire [WW-1:0] rsp_body_ts;
            wire [  15:0] rsp_flags;
            wire [  63:0] rsp_corr;
            wire [TW-1:0] rsp_ref;

            assign rsp_ts = rsp_ts_reg[g];
            assign rsp_body_ts = {rsp_ts[`ATW_TS_SEC], 2'b00, rsp_ts[`ATW_TS_NS]};

            // The editor adds departure - REF, so REF is t2 without its fraction
            assign rsp_flags = rsp_one_step_reg[g] ? 16'd0 : (16'd1 << `ATW_FLAG_TWO_STEP);
            assign rsp_corr = rsp_one_step_reg[g] ? 64'd0 : {48'd0, rsp_ts[`ATW_TS_FRAC]};
            assign rsp_ref = rsp_one_step_reg[g] ?
                {rsp_ts[`ATW_TS_SEC], rsp_ts[`ATW_TS_NS], 16'd0} : {TW{1'b0}};

            assign resp_body_all[g*WW+:WW] = rsp_body_ts;
            assign resp_corr_all[g*64+:64] = rsp_corr;

            atw_pdelay_txreq u_resp_word (
                .msg_type    (`ATW_MSG_PDELAY_RESP),
                .slot        (rsp_slot_reg[g]),
                .seq         (rsp_seq_reg[g]),
                .flags       (rsp_flags),
                .log_interval(8'h7F),
                .epoch       (rsp_epoch_reg[g]),
                .has_body    (1'b1),
                .one_step    (rsp_one_step_reg[g]),
                .ref_ts      (rsp_ref),
                .word        (m_resp_data[g*QW+:QW])
            );

            atw_pdelay_txreq u_rfu_word (
                .msg_type    (`ATW_MSG_PDELAY_RFU),
                .slot        (rfu_slot_reg[g]),
                .seq         (rfu_seq_reg[g]),
                .flags       (16'd0),
                .log_interval(8'h7F),
                .epoch       (rfu_epoch_reg[g]),
                .has_body    (1'b1),
                .one_step    (1'b0),
                .ref_ts      ({TW{1'b0}}),
                .word        (m_rfu_data[g*QW+:QW])
            );
        end
    endgenerate

    // Write each response body while its request waits. A Pdelay_Resp body
    // comes from the flops, a Follow_Up body from its word in the record
    // memory one cycle after the read is granted.
    atw_pick_lowest #(
        .N(2 * NP)
    ) u_body_pick (
        .request(body_due_reg),
        .found  (body_found),
        .index  (body_pick)
    );

    assign body_rfu                 = ({{(32 - $clog2(2 * NP)) {1'b0}}, body_pick} >= NP);
    assign body_entry               = body_rfu ? body_pick - NP[$clog2(2*NP)-1:0] : body_pick;
    assign body_port                = body_entry[PW-1:0];

    assign resp_load                = body_found && !body_rfu && !body_busy && !fetch_reg;
    assign body_read                = body_found && body_rfu && !body_busy && !fetch_reg;
    assign body_read_port           = body_port;
    assign {fetch_req_id, fetch_ts} = body_read_data[IDW+TW-1:0];
    assign body_read_unused         = body_read_data[WORD_W-1:IDW+TW];

    always @(posedge clk) begin
        if (body_read_grant) begin
            fetch_port_reg <= body_port;
        end
    end

    always @(*) begin
        body = {`ATW_BODY_W{1'b0}};
        if (fetch_reg) begin
            body[159:0] = {fetch_req_id, fetch_ts[`ATW_TS_SEC], 2'b00, fetch_ts[`ATW_TS_NS]};
            body_corr   = {48'd0, fetch_ts[`ATW_TS_FRAC]};
        end else begin
            body[159:0] = {rsp_req_id_reg[body_port], resp_body_all[body_port*WW+:WW]};
            body_corr   = resp_corr_all[body_port*64+:64];
        end
    end

    atw_tx_stage #(
        .NUM_PORTS(NP)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .load           (resp_load || (fetch_reg && rfu_word_reg[fetch_port_reg])),
        .load_port      (fetch_reg ? fetch_port_reg : body_port),
        .load_line      (fetch_reg ? LINE_RFU : LINE_RESP),
        .load_origin_now(1'b0),
        .load_body      (body),
        .load_corr      (body_corr),
        .busy           (body_busy),
        .m_valid        (m_body_valid),
        .m_port         (stage_port),
        .m_data         (m_body_data),
        .m_ready        (m_body_ready)
    );

    assign m_body_port    = {{(`ATW_PORT_W - PW) {1'b0}}, stage_port};
    assign m_resp_valid   = resp_valid_reg;
    assign m_rfu_valid    = rfu_valid_reg;
    assign rfu_word_valid = rfu_word_reg;
    assign count_inc      = count_reg;

endmodule
