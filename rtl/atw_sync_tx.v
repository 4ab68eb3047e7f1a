// Atwater-PTP sync TX requests

`include "atw_defs.vh"

module atw_sync_tx #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter DOM_INDEX_W  = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [           NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [           NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [           NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,
    input wire [           NUM_DOMAINS*8-1:0] cfg_log_interval,

    input wire                    post_sync,
    input wire                    post_fu,
    input wire [PORT_INDEX_W-1:0] post_port,
    input wire [ DOM_INDEX_W-1:0] post_dom,
    input wire [             3:0] post_slot,
    input wire [            15:0] post_seq,
    input wire [  `ATW_IVL_W-1:0] post_corr,
    input wire [ `ATW_BODY_W-1:0] post_body,
    input wire                    post_one_step,
    input wire                    post_origin_now,
    input wire [   `ATW_TS_W-1:0] post_ref,
    input wire [ `ATW_RATE_W-1:0] post_rate,

    output wire [             NUM_PORTS-1:0] sync_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] sync_data,
    input  wire [             NUM_PORTS-1:0] sync_ready,
    output wire [             NUM_PORTS-1:0] fu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] fu_data,
    input  wire [             NUM_PORTS-1:0] fu_ready,
    output wire [             NUM_PORTS-1:0] sync_busy_next,
    output wire [             NUM_PORTS-1:0] fu_busy_next,

    // Bodies to the ports
    output wire                   body_busy,
    output wire                   body_valid,
    output wire [`ATW_PORT_W-1:0] body_port,
    output wire [ `ATW_BWR_W-1:0] body_data,
    input  wire                   body_ready
);

    localparam NP = NUM_PORTS;
    localparam PW = PORT_INDEX_W;
    localparam DIW = DOM_INDEX_W;
    localparam DOMW = `ATW_DOM_W;
    localparam EW = `ATW_EPOCH_W;
    localparam QW = `ATW_TXREQ_W;
    localparam [2:0] LINE_SYNC = `ATW_TXQ_SYNC;
    localparam [2:0] LINE_FOLLOW_UP = `ATW_TXQ_FOLLOW_UP;

    reg  [  NP-1:0] sync_valid_reg;
    reg  [  NP-1:0] sync_valid_next;
    reg  [  QW-1:0] sync_data_reg   [0:NP-1];
    reg  [  QW-1:0] sync_data_next  [0:NP-1];
    reg  [  NP-1:0] fu_valid_reg;
    reg  [  NP-1:0] fu_valid_next;
    reg  [  QW-1:0] fu_data_reg     [0:NP-1];
    reg  [  QW-1:0] fu_data_next    [0:NP-1];
    reg  [  QW-1:0] request;
    reg  [DOMW-1:0] dom_wide;
    wire [     3:0] msg_type;
    wire            has_body;
    wire [  PW-1:0] stage_port;

    assign msg_type = post_sync ? `ATW_MSG_SYNC : `ATW_MSG_FOLLOW_UP;

    // Write a body for every one-step Sync, a grandmaster one too, for its Follow_Up TLV
    assign has_body = post_fu || post_one_step;

    // Build the request word
    always @(*) begin : request_build
        dom_wide = {DOMW{1'b0}};
        dom_wide[DIW-1:0] = post_dom;
        request = {QW{1'b0}};
        request[`ATW_Q_HANDLE] = {post_slot, dom_wide, msg_type, `ATW_ENG_SYNC};
        request[`ATW_Q_TYPE] = msg_type;
        request[`ATW_Q_DOM] = dom_wide;
        request[`ATW_Q_DOMAIN_NUM] = cfg_dom_number[post_dom*8+:8];
        request[`ATW_Q_MAJOR_SDO] = cfg_dom_major_sdo[post_dom*4+:4];
        request[`ATW_Q_MINOR_SDO] = cfg_dom_minor_sdo[post_dom*8+:8];
        request[`ATW_Q_SEQ] = post_seq;
        request[`ATW_Q_FLAGS]       = (post_sync && !post_one_step) ? (16'd1 << `ATW_FLAG_TWO_STEP) : 16'd0;
        request[`ATW_Q_LOG_INT] = cfg_log_interval[post_dom*8+:8];
        request[`ATW_Q_PORT_EPOCH] = port_epoch[post_port*EW+:EW];
        request[`ATW_Q_STEP_EPOCH] = dom_step_epoch[post_dom*EW+:EW];
        request[`ATW_Q_DOM_EPOCH] = dom_epoch[post_dom*EW+:EW];
        request[`ATW_Q_ONE_STEP] = post_one_step;
        request[`ATW_Q_HAS_BODY] = has_body;
        request[`ATW_Q_REF] = post_ref;
        request[`ATW_Q_RATE] = post_rate;
        request[`ATW_Q_ORIGIN_NOW] = post_origin_now;
    end

    // Hold each request until its port takes it, drop it on a port reset
    always @(*) begin : request_next
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            sync_valid_next[p] = sync_valid_reg[p] && !sync_ready[p];
            fu_valid_next[p]   = fu_valid_reg[p] && !fu_ready[p];
            sync_data_next[p]  = sync_data_reg[p];
            fu_data_next[p]    = fu_data_reg[p];
            if (post_sync && (post_port == p[PW-1:0])) begin
                sync_valid_next[p] = 1'b1;
                sync_data_next[p]  = request;
            end
            if (post_fu && (post_port == p[PW-1:0])) begin
                fu_valid_next[p] = 1'b1;
                fu_data_next[p]  = request;
            end
            if (port_rst[p]) begin
                sync_valid_next[p] = 1'b0;
                fu_valid_next[p]   = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sync_valid_reg <= {NP{1'b0}};
            fu_valid_reg   <= {NP{1'b0}};
        end else begin
            sync_valid_reg <= sync_valid_next;
            fu_valid_reg   <= fu_valid_next;
        end
    end

    // Datapath without reset, qualified by the valid bits
    always @(posedge clk) begin : request_data
        integer p;

        for (p = 0; p < NP; p = p + 1) begin
            sync_data_reg[p] <= sync_data_next[p];
            fu_data_reg[p]   <= fu_data_next[p];
        end
    end

    // Copy the body and correction into the port's body slot
    atw_tx_stage #(
        .NUM_PORTS(NP)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .load           ((post_sync || post_fu) && has_body),
        .load_port      (post_port),
        .load_line      (post_sync ? LINE_SYNC : LINE_FOLLOW_UP),
        .load_origin_now(post_origin_now),
        .load_body      (post_body),
        .load_corr      (post_corr),
        .busy           (body_busy),
        .m_valid        (body_valid),
        .m_port         (stage_port),
        .m_data         (body_data),
        .m_ready        (body_ready)
    );

    assign body_port = {{(`ATW_PORT_W - PW) {1'b0}}, stage_port};

    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_out
            assign sync_data[g*QW+:QW] = sync_data_reg[g];
            assign fu_data[g*QW+:QW]   = fu_data_reg[g];
        end
    endgenerate

    assign sync_valid     = sync_valid_reg;
    assign fu_valid       = fu_valid_reg;
    assign sync_busy_next = sync_valid_next;
    assign fu_busy_next   = fu_valid_next;

endmodule
