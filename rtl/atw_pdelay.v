// Atwater-PTP peer delay engine

`include "atw_defs.vh"

module atw_pdelay #(
    parameter NUM_PORTS = 4
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,
    input  wire [   `ATW_CLKID_W-1:0] cfg_clock_id,

    input  wire [                 NUM_PORTS-1:0] desc_valid,
    output wire [                 NUM_PORTS-1:0] desc_req,
    input  wire [                 NUM_PORTS-1:0] desc_grant,
    input  wire [                 NUM_PORTS-1:0] desc_word_valid,
    input  wire [NUM_PORTS*`ATW_DESC_WORD_W-1:0] desc_word_data,
    input  wire [                 NUM_PORTS-1:0] desc_word_last,
    input  wire [                 NUM_PORTS-1:0] desc_word_drop,
    input  wire [                 NUM_PORTS-1:0] rec_valid,
    input  wire [      NUM_PORTS*`ATW_REC_W-1:0] rec_data,
    output wire [                 NUM_PORTS-1:0] rec_ready,

    output wire [             NUM_PORTS-1:0] resp_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] resp_data,
    input  wire [             NUM_PORTS-1:0] resp_ready,
    output wire [             NUM_PORTS-1:0] rfu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] rfu_data,
    input  wire [             NUM_PORTS-1:0] rfu_ready,
    output wire                              body_valid,
    output wire [           `ATW_PORT_W-1:0] body_port,
    output wire [            `ATW_BWR_W-1:0] body_data,
    input  wire                              body_ready,
    output wire [             NUM_PORTS-1:0] req_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] req_data,
    input  wire [             NUM_PORTS-1:0] req_ready,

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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `ATW_DIV_D_W-1:0] div_rsp_rem,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        div_rsp_ovf,
    input  wire [`ATW_ARITH_TAG_W-1:0] div_rsp_tag,

    output wire [ NUM_PORTS*`ATW_IVL_W-1:0] link_delay,
    output wire [NUM_PORTS*`ATW_RATE_W-1:0] nrr,
    output wire [            NUM_PORTS-1:0] as_capable,
    output wire [           `ATW_IRQ_W-1:0] irq_event
);

    localparam NP = NUM_PORTS;
    localparam IXW = (NP > 1) ? $clog2(NP) : 1;
    localparam NUM_CNT = 10;
    localparam CNT_OUTLIER = 7;
    localparam NUM_WORK = 1;
    localparam NUM_KINDS = NUM_WORK + 2;
    localparam RECORD_W = 256;

    // Take the port resets and epochs through a register, so that no path of the unit starts at them
    reg [             NUM_PORTS-1:0] port_rst_reg;
    reg [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch_reg;

    // Register the clockIdentity before the own-identity compare, which feeds
    // the state memory. It is locked once set, so the cycle of lag is harmless.
    reg [          `ATW_CLKID_W-1:0] clock_id_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            port_rst_reg   <= {NUM_PORTS{1'b1}};
            port_epoch_reg <= {NUM_PORTS * `ATW_EPOCH_W{1'b0}};
            clock_id_reg   <= {`ATW_CLKID_W{1'b0}};
        end else begin
            port_rst_reg   <= port_rst;
            port_epoch_reg <= port_epoch;
            clock_id_reg   <= cfg_clock_id;
        end
    end

    // Configuration
    wire                  cfg_enable;
    wire [          31:0] cfg_interval;
    wire [           7:0] cfg_log_interval;
    wire [          31:0] cfg_timeout;
    wire [           7:0] cfg_nrr_window;
    wire [           7:0] cfg_allowed_lost;
    wire [           7:0] cfg_multi_limit;
    wire [          31:0] cfg_pause;
    wire [          31:0] cfg_delay_thresh;
    wire [          31:0] cfg_gate;
    wire [           7:0] cfg_gate_limit;
    wire                  cfg_select_min;
    wire [           2:0] cfg_select_window;
    wire [        NP-1:0] cfg_one_step;
    wire                  interval_write;
    wire                  disable_write;
    wire                  select_write;

    // Front end to sequencer
    wire                  item_valid;
    wire [ NUM_KINDS-1:0] item_kind;
    wire [       IXW-1:0] item_port;
    wire [ `ATW_DP_W-1:0] item_desc;
    wire [`ATW_REC_W-1:0] item_rec;
    wire                  item_stale;
    wire                  timer_req;

    // Sequencer to calculator
    wire                  exchange_write;
    wire [       IXW-1:0] exchange_write_port;
    wire [           1:0] exchange_write_index;
    wire [  RECORD_W-1:0] exchange_write_data;
    wire [      4*NP-1:0] exchange_valid;
    wire                  body_read;
    wire [       IXW-1:0] body_read_port;
    wire                  body_read_grant;
    wire [  RECORD_W-1:0] body_read_data;
    wire [        NP-1:0] done_pend;
    wire                  done_take;
    wire [       IXW-1:0] done_take_port;

    // Results, status and events
    wire [        NP-1:0] delay_valid;
    wire [        NP-1:0] nrr_valid;
    wire [      NP*8-1:0] gate_count;
    wire [     NP*24-1:0] port_health;
    wire [        NP-1:0] outlier_inc;
    wire [NP*NUM_CNT-1:0] seq_count_inc;
    reg  [NP*NUM_CNT-1:0] count_inc;
    reg  [     NP*32-1:0] port_status;
    wire                  irq_as_capable;
    wire                  irq_multi_resp;

    atw_pdelay_regs #(
        .NUM_PORTS(NP),
        .NUM_CNT  (NUM_CNT)
    ) u_regs (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_valid        (reg_valid),
        .reg_write        (reg_write),
        .reg_addr         (reg_addr),
        .reg_wdata        (reg_wdata),
        .reg_rdata        (reg_rdata),
        .reg_hit          (reg_hit),
        .count_inc        (count_inc),
        .port_delay       (link_delay),
        .port_nrr         (nrr),
        .port_status      (port_status),
        .cfg_enable       (cfg_enable),
        .cfg_interval     (cfg_interval),
        .cfg_log_interval (cfg_log_interval),
        .cfg_timeout      (cfg_timeout),
        .cfg_nrr_window   (cfg_nrr_window),
        .cfg_allowed_lost (cfg_allowed_lost),
        .cfg_multi_limit  (cfg_multi_limit),
        .cfg_pause        (cfg_pause),
        .cfg_delay_thresh (cfg_delay_thresh),
        .cfg_gate         (cfg_gate),
        .cfg_gate_limit   (cfg_gate_limit),
        .cfg_select_min   (cfg_select_min),
        .cfg_select_window(cfg_select_window),
        .cfg_one_step     (cfg_one_step),
        .interval_write   (interval_write),
        .disable_write    (disable_write),
        .select_write     (select_write)
    );

    // Records, descriptors and timers share one turn each
    atw_eng_front #(
        .NUM_PORTS (NP),
        .NUM_WORK  (NUM_WORK),
        .DESC_W    (`ATW_DP_W),
        .DESC_WORDS(`ATW_DP_WORDS)
    ) u_front (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst_reg),
        .s_desc_valid     (desc_valid),
        .s_desc_req       (desc_req),
        .s_desc_grant     (desc_grant),
        .s_desc_word_valid(desc_word_valid),
        .s_desc_word_data (desc_word_data),
        .s_desc_word_last (desc_word_last),
        .s_desc_word_drop (desc_word_drop),
        .s_rec_valid      (rec_valid),
        .s_rec_data       (rec_data),
        .s_rec_ready      (rec_ready),
        .work_req         (timer_req),
        .m_item_valid     (item_valid),
        .m_item_ready     (1'b1),
        .m_item_kind      (item_kind),
        .m_item_port      (item_port),
        .m_item_desc      (item_desc),
        .m_item_rec       (item_rec),
        .m_item_stale     (item_stale)
    );

    atw_pdelay_seq #(
        .NUM_PORTS   (NP),
        .NUM_CNT     (NUM_CNT),
        .PORT_INDEX_W(IXW),
        .WORD_W      (RECORD_W)
    ) u_seq (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_rst            (port_rst_reg),
        .port_epoch          (port_epoch_reg),
        .cfg_clock_id        (clock_id_reg),
        .cfg_enable          (cfg_enable),
        .cfg_interval        (cfg_interval),
        .cfg_log_interval    (cfg_log_interval),
        .cfg_timeout         (cfg_timeout),
        .cfg_allowed_lost    (cfg_allowed_lost),
        .cfg_multi_limit     (cfg_multi_limit),
        .cfg_pause           (cfg_pause),
        .cfg_delay_thresh    (cfg_delay_thresh),
        .cfg_one_step        (cfg_one_step),
        .interval_write      (interval_write),
        .disable_write       (disable_write),
        .s_item_valid        (item_valid),
        .s_item_kind         (item_kind),
        .s_item_port         (item_port),
        .s_item_desc         (item_desc),
        .s_item_rec          (item_rec),
        .s_item_stale        (item_stale),
        .timer_req           (timer_req),
        .m_resp_valid        (resp_valid),
        .m_resp_data         (resp_data),
        .m_resp_ready        (resp_ready),
        .m_rfu_valid         (rfu_valid),
        .m_rfu_data          (rfu_data),
        .m_rfu_ready         (rfu_ready),
        .m_body_valid        (body_valid),
        .m_body_port         (body_port),
        .m_body_data         (body_data),
        .m_body_ready        (body_ready),
        .m_req_valid         (req_valid),
        .m_req_data          (req_data),
        .m_req_ready         (req_ready),
        .exchange_write      (exchange_write),
        .exchange_write_port (exchange_write_port),
        .exchange_write_index(exchange_write_index),
        .exchange_write_data (exchange_write_data),
        .exchange_valid      (exchange_valid),
        .body_read           (body_read),
        .body_read_port      (body_read_port),
        .body_read_grant     (body_read_grant),
        .body_read_data      (body_read_data),
        .done_pend           (done_pend),
        .done_take           (done_take),
        .done_take_port      (done_take_port),
        .delay_valid         (delay_valid),
        .nrr_valid           (nrr_valid),
        .delay_value         (link_delay),
        .as_capable          (as_capable),
        .port_health         (port_health),
        .count_inc           (seq_count_inc),
        .irq_as_capable      (irq_as_capable),
        .irq_multi_resp      (irq_multi_resp)
    );

    atw_pdelay_calc #(
        .NUM_PORTS   (NP),
        .PORT_INDEX_W(IXW),
        .WORD_W      (RECORD_W)
    ) u_calc (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_rst            (port_rst_reg),
        .port_epoch          (port_epoch_reg),
        .cfg_nrr_window      (cfg_nrr_window),
        .cfg_gate            (cfg_gate),
        .cfg_gate_limit      (cfg_gate_limit),
        .cfg_select_min      (cfg_select_min),
        .cfg_select_window   (cfg_select_window),
        .select_write        (select_write),
        .exchange_write      (exchange_write),
        .exchange_write_port (exchange_write_port),
        .exchange_write_index(exchange_write_index),
        .exchange_write_data (exchange_write_data),
        .exchange_valid      (exchange_valid),
        .body_read           (body_read),
        .body_read_port      (body_read_port),
        .body_read_grant     (body_read_grant),
        .body_read_data      (body_read_data),
        .done_pend           (done_pend),
        .done_take           (done_take),
        .done_take_port      (done_take_port),
        .mul_req_valid       (mul_req_valid),
        .mul_req_ready       (mul_req_ready),
        .mul_req_a           (mul_req_a),
        .mul_req_b           (mul_req_b),
        .mul_req_tag         (mul_req_tag),
        .mul_rsp_valid       (mul_rsp_valid),
        .mul_rsp_product     (mul_rsp_product),
        .mul_rsp_tag         (mul_rsp_tag),
        .div_req_valid       (div_req_valid),
        .div_req_ready       (div_req_ready),
        .div_req_num         (div_req_num),
        .div_req_den         (div_req_den),
        .div_req_tag         (div_req_tag),
        .div_rsp_valid       (div_rsp_valid),
        .div_rsp_quot        (div_rsp_quot),
        .div_rsp_ovf         (div_rsp_ovf),
        .div_rsp_tag         (div_rsp_tag),
        .delay_valid         (delay_valid),
        .nrr_valid           (nrr_valid),
        .delay_value         (link_delay),
        .nrr_value           (nrr),
        .gate_count          (gate_count),
        .outlier_inc         (outlier_inc)
    );

    // Merge counter events and status
    always @(*) begin : status_merge
        integer p;

        count_inc = seq_count_inc;
        for (p = 0; p < NP; p = p + 1) begin
            count_inc[p*NUM_CNT+CNT_OUTLIER] = outlier_inc[p];
            port_status[p*32+:32]            = {gate_count[p*8+:8], port_health[p*24+:24]};
            port_status[p*32+0]              = as_capable[p];
            port_status[p*32+1]              = delay_valid[p];
            port_status[p*32+2]              = nrr_valid[p];
        end
    end

    assign irq_event = ({{(`ATW_IRQ_W - 1) {1'b0}}, irq_as_capable} << `ATW_IRQ_AS_CAPABLE)
        | ({{(`ATW_IRQ_W - 1) {1'b0}}, irq_multi_resp} << `ATW_IRQ_MULTI_RESP);

endmodule
