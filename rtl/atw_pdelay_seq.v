// Atwater-PTP peer delay exchanges

`include "atw_defs.vh"

module atw_pdelay_seq #(
    parameter NUM_PORTS    = 4,
    parameter NUM_CNT      = 10,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter WORD_W       = 256
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [          `ATW_CLKID_W-1:0] cfg_clock_id,

    input wire                 cfg_enable,
    input wire [         31:0] cfg_interval,
    input wire [          7:0] cfg_log_interval,
    input wire [         31:0] cfg_timeout,
    input wire [          7:0] cfg_allowed_lost,
    input wire [          7:0] cfg_multi_limit,
    input wire [         31:0] cfg_pause,
    input wire [         31:0] cfg_delay_thresh,
    input wire [NUM_PORTS-1:0] cfg_one_step,
    input wire                 interval_write,
    input wire                 disable_write,

    // Items from the engine front end
    input  wire                    s_item_valid,
    input  wire [             2:0] s_item_kind,
    input  wire [PORT_INDEX_W-1:0] s_item_port,
    // Synthesis trims the descriptor and record fields this engine ignores
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ATW_DP_W-1:0] s_item_desc,
    input  wire [  `ATW_REC_W-1:0] s_item_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    s_item_stale,
    output wire                    timer_req,

    // TX requests per port
    output wire [             NUM_PORTS-1:0] m_resp_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] m_resp_data,
    input  wire [             NUM_PORTS-1:0] m_resp_ready,
    output wire [             NUM_PORTS-1:0] m_rfu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] m_rfu_data,
    input  wire [             NUM_PORTS-1:0] m_rfu_ready,
    output wire                              m_body_valid,
    output wire [           `ATW_PORT_W-1:0] m_body_port,
    output wire [            `ATW_BWR_W-1:0] m_body_data,
    input  wire                              m_body_ready,
    output wire [             NUM_PORTS-1:0] m_req_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] m_req_data,
    input  wire [             NUM_PORTS-1:0] m_req_ready,

    // Exchange words to the state memory
    output wire                    exchange_write,
    output wire [PORT_INDEX_W-1:0] exchange_write_port,
    output wire [             1:0] exchange_write_index,
    output wire [      WORD_W-1:0] exchange_write_data,
    output wire [ 4*NUM_PORTS-1:0] exchange_valid,
    output wire                    body_read,
    output wire [PORT_INDEX_W-1:0] body_read_port,
    input  wire                    body_read_grant,
    input  wire [      WORD_W-1:0] body_read_data,

    // Completed exchanges for the calculator
    output wire [   NUM_PORTS-1:0] done_pend,
    input  wire                    done_take,
    input  wire [PORT_INDEX_W-1:0] done_take_port,

    // Published results
    input wire [           NUM_PORTS-1:0] delay_valid,
    input wire [           NUM_PORTS-1:0] nrr_valid,
    input wire [NUM_PORTS*`ATW_IVL_W-1:0] delay_value,

    output wire [        NUM_PORTS-1:0] as_capable,
    output wire [     NUM_PORTS*24-1:0] port_health,
    output wire [NUM_PORTS*NUM_CNT-1:0] count_inc,
    output wire                         irq_as_capable,
    output wire                         irq_multi_resp
);

    localparam NP = NUM_PORTS;
    localparam PW = `ATW_PORT_W;
    localparam EW = `ATW_EPOCH_W;
    localparam TW = `ATW_TS_W;
    localparam WW = `ATW_WTS_W;
    localparam IDW = `ATW_PORTID_W;

    // Item kinds
    localparam KIND_REC = 0;
    localparam KIND_DESC = 1;
    localparam KIND_TIMER = 2;

    // Item decode
    wire                     timer_item;
    wire                     rec_take;
    wire                     desc_take;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`ATW_HANDLE_W-1:0] rec_handle;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [           TW-1:0] rec_ts;
    wire                     rec_live;
    wire                     rec_is_req;
    wire                     rec_is_resp;
    wire [              3:0] desc_type;
    wire [             15:0] desc_seq;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [             15:0] desc_flags;
    wire [             63:0] desc_corr;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [          IDW-1:0] desc_src_id;
    wire [           TW-1:0] desc_ts;
    /* verilator lint_off UNUSEDSIGNAL */
    /* verilator lint_on UNUSEDSIGNAL */
    wire [           WW-1:0] desc_body_ts;
    wire [          IDW-1:0] desc_body_id;
    wire                     desc_live;
    reg  [           PW-1:0] item_port_wide;
    wire [          IDW-1:0] own_id;
    wire [           EW-1:0] item_epoch;

    // Initiator and responder
    wire [           NP-1:0] init_rec_hit;
    wire                     init_write;
    wire [              1:0] init_write_index;
    wire [       WORD_W-1:0] init_write_data;
    wire [         3*NP-1:0] init_valid;
    wire                     rfu_write;
    wire [       WORD_W-1:0] rfu_write_data;
    wire [           NP-1:0] rfu_word_valid;
    wire [   NP*NUM_CNT-1:0] init_count_inc;
    wire [   NP*NUM_CNT-1:0] resp_count_inc;

    // Decode the item
    assign timer_item = s_item_valid && s_item_kind[KIND_TIMER];
    assign rec_take = s_item_valid && s_item_kind[KIND_REC];
    assign desc_take = s_item_valid && s_item_kind[KIND_DESC] && desc_live;
    assign item_epoch = port_epoch[s_item_port*EW+:EW];

    assign rec_handle = s_item_rec[`ATW_R_HANDLE];
    assign rec_ts = s_item_rec[`ATW_R_TS_LOCAL];
    // The front end offers an item in the cycle after its last word and the engine
    // takes it at once, so no reset pulse falls between the check and the take
    assign rec_live = (s_item_rec[`ATW_R_PORT_EPOCH] == item_epoch) && !port_rst[s_item_port] &&
        !s_item_stale;
    assign rec_is_req = (rec_handle[`ATW_H_ENG] == `ATW_ENG_PDELAY)
        && (rec_handle[`ATW_H_TYPE] == `ATW_MSG_PDELAY_REQ);
    assign rec_is_resp = (rec_handle[`ATW_H_ENG] == `ATW_ENG_PDELAY)
        && (rec_handle[`ATW_H_TYPE] == `ATW_MSG_PDELAY_RESP);

    assign desc_type = s_item_desc[`ATW_DP_TYPE];
    assign desc_seq = s_item_desc[`ATW_DP_SEQ];
    assign desc_flags = s_item_desc[`ATW_DP_FLAGS];
    assign desc_corr = s_item_desc[`ATW_DP_CORR];
    assign desc_src_id = s_item_desc[`ATW_DP_SRC_ID];
    assign desc_ts = s_item_desc[`ATW_DP_TS_LOCAL];
    assign desc_body_ts = s_item_desc[`ATW_DP_TS];
    assign desc_body_id = s_item_desc[`ATW_DP_REQ_ID];
    assign desc_live = (s_item_desc[`ATW_DP_PORT_EPOCH] == item_epoch) && !port_rst[s_item_port]
        && cfg_enable;

    always @(*) begin
        item_port_wide                   = {PW{1'b0}};
        item_port_wide[PORT_INDEX_W-1:0] = s_item_port;
    end

    assign own_id = {cfg_clock_id, {13'd0, item_port_wide} + 16'd1};

    atw_pdelay_init #(
        .NUM_PORTS   (NP),
        .NUM_CNT     (NUM_CNT),
        .PORT_INDEX_W(PORT_INDEX_W),
        .WORD_W      (WORD_W)
    ) u_init (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_rst            (port_rst),
        .port_epoch          (port_epoch),
        .cfg_enable          (cfg_enable),
        .cfg_interval        (cfg_interval),
        .cfg_log_interval    (cfg_log_interval),
        .cfg_timeout         (cfg_timeout),
        .cfg_allowed_lost    (cfg_allowed_lost),
        .cfg_multi_limit     (cfg_multi_limit),
        .cfg_pause           (cfg_pause),
        .cfg_delay_thresh    (cfg_delay_thresh),
        .interval_write      (interval_write),
        .disable_write       (disable_write),
        .item_port           (s_item_port),
        .timer_item          (timer_item),
        .timer_req           (timer_req),
        .rec_take            (rec_take),
        .rec_live            (rec_live),
        .rec_is_req          (rec_is_req),
        .rec_slot            (rec_handle[`ATW_H_SLOT]),
        .rec_seq             (s_item_rec[`ATW_R_SEQ]),
        .rec_ts              (rec_ts),
        .rec_hit             (init_rec_hit),
        .desc_take           (desc_take),
        .desc_type           (desc_type),
        .desc_seq            (desc_seq),
        .desc_two_step       (desc_flags[`ATW_FLAG_TWO_STEP]),
        .desc_corr           (desc_corr[47:0]),
        .desc_src_id         (desc_src_id),
        .desc_own_id         (desc_body_id == own_id),
        .desc_ts             (desc_ts),
        .desc_body_ts        (desc_body_ts),
        .m_req_valid         (m_req_valid),
        .m_req_data          (m_req_data),
        .m_req_ready         (m_req_ready),
        .exchange_write      (init_write),
        .exchange_write_port (exchange_write_port),
        .exchange_write_index(init_write_index),
        .exchange_write_data (init_write_data),
        .exchange_valid      (init_valid),
        .done_pend           (done_pend),
        .done_take           (done_take),
        .done_take_port      (done_take_port),
        .delay_valid         (delay_valid),
        .nrr_valid           (nrr_valid),
        .delay_value         (delay_value),
        .as_capable          (as_capable),
        .port_health         (port_health),
        .count_inc           (init_count_inc),
        .irq_as_capable      (irq_as_capable),
        .irq_multi_resp      (irq_multi_resp)
    );

    atw_pdelay_resp #(
        .NUM_PORTS   (NP),
        .NUM_CNT     (NUM_CNT),
        .PORT_INDEX_W(PORT_INDEX_W),
        .WORD_W      (WORD_W)
    ) u_resp (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .cfg_one_step   (cfg_one_step),
        .item_port      (s_item_port),
        .item_epoch     (item_epoch),
        .rec_take       (rec_take),
        .rec_live       (rec_live),
        .rec_is_resp    (rec_is_resp),
        .rec_slot       (rec_handle[`ATW_H_SLOT]),
        .rec_seq        (s_item_rec[`ATW_R_SEQ]),
        .rec_ts         (rec_ts),
        .init_rec_hit   (init_rec_hit),
        .desc_take      (desc_take),
        .desc_type      (desc_type),
        .desc_seq       (desc_seq),
        .desc_src_id    (desc_src_id),
        .desc_ts        (desc_ts),
        .m_resp_valid   (m_resp_valid),
        .m_resp_data    (m_resp_data),
        .m_resp_ready   (m_resp_ready),
        .m_rfu_valid    (m_rfu_valid),
        .m_rfu_data     (m_rfu_data),
        .m_rfu_ready    (m_rfu_ready),
        .rfu_write      (rfu_write),
        .rfu_write_data (rfu_write_data),
        .rfu_word_valid (rfu_word_valid),
        .body_read      (body_read),
        .body_read_port (body_read_port),
        .body_read_grant(body_read_grant),
        .body_read_data (body_read_data),
        .m_body_valid   (m_body_valid),
        .m_body_port    (m_body_port),
        .m_body_data    (m_body_data),
        .m_body_ready   (m_body_ready),
        .count_inc      (resp_count_inc)
    );

    // One item writes at most one word, a record goes to one side only
    assign exchange_write       = init_write || rfu_write;
    assign exchange_write_index = rfu_write ? 2'd3 : init_write_index;
    assign exchange_write_data  = rfu_write ? rfu_write_data : init_write_data;

    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_valid
            assign exchange_valid[g*4+:4] = {rfu_word_valid[g], init_valid[g*3+:3]};
        end
    endgenerate

    // Each counter event comes from one side only
    assign count_inc = init_count_inc | resp_count_inc;

endmodule
