// Atwater-PTP sync engine

`include "atw_defs.vh"

module atw_sync #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire [           NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [           NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [           NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,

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

    output wire [             NUM_PORTS-1:0] sync_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] sync_data,
    input  wire [             NUM_PORTS-1:0] sync_ready,
    output wire [             NUM_PORTS-1:0] fu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0] fu_data,
    input  wire [             NUM_PORTS-1:0] fu_ready,
    output wire                              body_valid,
    output wire [           `ATW_PORT_W-1:0] body_port,
    output wire [            `ATW_BWR_W-1:0] body_data,
    input  wire                              body_ready,

    input wire [             NUM_PORTS*`ATW_IVL_W-1:0] link_delay,
    input wire [            NUM_PORTS*`ATW_RATE_W-1:0] nrr,
    input wire [                        NUM_PORTS-1:0] as_capable,
    input wire [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input wire [                      NUM_DOMAINS-1:0] is_gm,

    output wire [              NUM_PORTS-1:0] one_step_rx_cfg,
    input  wire [  NUM_DOMAINS*NUM_PORTS-1:0] nbr_one_step_rx,
    output wire [NUM_DOMAINS*`ATW_RATE_W-1:0] dom_rate_ratio,

    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag,

    output wire                   smp_valid,
    output wire [ `ATW_SMP_W-1:0] smp_data,
    input  wire                   smp_ready,
    output wire [NUM_DOMAINS-1:0] sync_loss,
    output wire [ `ATW_IRQ_W-1:0] irq_event
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NDP = NUM_DOMAINS * NUM_PORTS;
    localparam PW = (NP > 1) ? $clog2(NP) : 1;
    localparam DIW = (ND > 1) ? $clog2(ND) : 1;
    localparam DPW = (NDP > 1) ? $clog2(NDP) : 1;
    localparam QW = `ATW_TXREQ_W;
    localparam DOMW = `ATW_DOM_W;
    localparam TLV_W = 144;

    // Take the port and domain resets and epochs through a register, so that no path of the
    // unit starts at them. The offset sample alone checks the domain epochs as they come.
    reg [               NUM_PORTS-1:0] port_rst_reg;
    reg [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch_reg;
    reg [             NUM_DOMAINS-1:0] dom_rst_reg;
    reg [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            port_rst_reg   <= {NUM_PORTS{1'b1}};
            port_epoch_reg <= {NUM_PORTS * `ATW_EPOCH_W{1'b0}};
            dom_rst_reg    <= {NUM_DOMAINS{1'b1}};
            dom_epoch_reg  <= {NUM_DOMAINS * `ATW_EPOCH_W{1'b0}};
        end else begin
            port_rst_reg   <= port_rst;
            port_epoch_reg <= port_epoch;
            dom_rst_reg    <= dom_rst;
            dom_epoch_reg  <= dom_epoch;
        end
    end

    // Work sources of the front end: Follow_Up relay, Sync generation, timers
    localparam NUM_WORK = 3;
    localparam NUM_KINDS = NUM_WORK + 2;

    // Counters per domain
    localparam NUM_CNT = 10;
    localparam CNT_TX_SYNC = 5;
    localparam CNT_TX_FU = 6;

    // Role decode
    reg  [           ND-1:0] slave_valid_reg;
    reg  [           ND-1:0] slave_valid_next;
    reg  [        ND*PW-1:0] slave_port_reg;
    reg  [        ND*PW-1:0] slave_port_next;
    reg  [          NDP-1:0] master_role_reg;
    reg  [          NDP-1:0] master_role_next;
    wire [           ND-1:0] slave_valid;
    wire [        ND*PW-1:0] slave_port;
    reg  [          NDP-1:0] master_mask;
    wire [          NDP-1:0] one_step_oper;

    // Registers
    wire [           ND-1:0] cfg_relay;
    wire [           ND-1:0] cfg_sample;
    wire [        ND*32-1:0] cfg_interval;
    wire [         ND*8-1:0] cfg_log_interval;
    wire [        ND*32-1:0] cfg_timeout;
    wire [           NP-1:0] cfg_one_step_tx;
    wire [   ND*NUM_CNT-1:0] count_inc;
    reg  [         ND*4-1:0] tx_sync_count;
    reg  [         ND*4-1:0] tx_fu_count;
    reg  [        ND*32-1:0] slave_status;
    reg  [        ND*32-1:0] last_seq_status;
    wire [           ND-1:0] last_valid;
    wire [        ND*16-1:0] last_seq;

    // Front end item
    wire                     item_valid;
    wire                     item_ready;
    wire [    NUM_KINDS-1:0] item_kind;
    wire [           PW-1:0] item_port;
    wire [    `ATW_DS_W-1:0] item_desc;
    wire [   `ATW_REC_W-1:0] item_rec;
    wire                     item_stale;
    wire [     NUM_WORK-1:0] work_req;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [             15:0] item_flags;
    wire [  `ATW_BODY_W-1:0] item_body;
    /* verilator lint_on UNUSEDSIGNAL */

    // Slave-side commands and read port
    wire [          DIW-1:0] slv_cmd_dom;
    wire                     slv_accept;
    wire                     slv_fu_match;
    wire                     slv_rx_timeout;
    wire                     slv_pend_expire;
    wire                     slv_gm_tick;
    wire [          DIW-1:0] slv_rd_dom;
    wire                     slv_last_valid;
    wire [             15:0] slv_last_seq;
    wire                     slv_pend_valid;
    wire [             15:0] slv_pend_seq;
    wire [           PW-1:0] slv_pend_port;
    wire                     timer_any;
    wire [          DIW-1:0] timer_dom;
    wire                     timer_rx;
    wire                     timer_pend;

    // Relay commands and read ports
    wire [          DIW-1:0] rly_cmd_dom;
    wire                     rly_post;
    wire                     rly_post_gm;
    wire [           NP-1:0] rly_post_mask;
    wire                     rly_context_clear;
    wire                     rly_publish;
    wire [  `ATW_RATE_W-1:0] rly_pub_rate;
    wire [   `ATW_WTS_W-1:0] rly_pub_origin;
    wire [   `ATW_IVL_W-1:0] rly_pub_corr;
    wire [        TLV_W-1:0] rly_pub_tlv;
    wire [    `ATW_TS_W-1:0] rly_pub_ref;
    wire [          DPW-1:0] rly_cmd_dp;
    wire                     rly_sync_sent;
    wire                     rly_sync_one_step;
    wire                     rly_rec_in;
    wire [    `ATW_TS_W-1:0] rly_rec_ts;
    wire                     rly_fu_sent;
    wire [          DPW-1:0] rly_rd_dp;
    wire [              1:0] rly_state;
    wire                     rly_gm;
    wire [             15:0] rly_seq;
    wire [              3:0] rly_slot;
    wire [          DIW-1:0] rly_rd_dom;
    wire                     rly_context_ready;
    wire [  `ATW_RATE_W-1:0] rly_rate;

    // Record store and its working register
    wire                     st_start;
    wire                     st_start_entry;
    wire                     st_start_slave;
    wire                     st_start_context;
    wire [          DIW-1:0] st_dom;
    wire [           PW-1:0] st_port;
    wire                     st_start_ready;
    wire                     st_loaded;
    wire                     st_rec_ready;
    wire [    `ATW_TS_W-1:0] rly_ts;
    wire [`ATW_PORTID_W-1:0] slv_src;
    wire [    `ATW_TS_W-1:0] slv_pend_t_local;
    wire [    `ATW_TS_W-1:0] slv_pend_t_dom;
    wire [ `ATW_EPOCH_W-1:0] slv_pend_step;
    wire                     slv_step_fresh;
    wire [   `ATW_IVL_W-1:0] slv_pend_corr;
    wire [   `ATW_WTS_W-1:0] rly_origin;
    wire [   `ATW_IVL_W-1:0] rly_corr;
    wire [        TLV_W-1:0] rly_tlv;
    wire [    `ATW_TS_W-1:0] rly_ref;
    wire                     sync_pick_valid;
    wire [          DIW-1:0] sync_pick_dom;
    wire [           PW-1:0] sync_pick_port;
    wire                     sync_pick_one_step;
    wire                     fu_pick_valid;
    wire [          DIW-1:0] fu_pick_dom;
    wire [           PW-1:0] fu_pick_port;
    wire [           NP-1:0] sync_busy_next;

    // Arithmetic and TX request handshakes
    wire                     calc_load;
    wire [   `ATW_IVL_W-1:0] calc_load_fu_corr;
    wire                     calc_step_up;
    wire                     calc_step_rate;
    wire                     calc_step_link;
    wire                     calc_step_sum;
    wire                     calc_step_total;
    wire                     calc_step_parts;
    wire                     calc_step_span;
    wire                     calc_step_resid;
    wire                     calc_step_relay;
    wire [           PW-1:0] job_port;
    wire [          DIW-1:0] job_dom;
    wire [ `ATW_EPOCH_W-1:0] job_epoch;
    wire                     mul_free;
    wire                     mul_done;
    wire [  `ATW_TIME_W-1:0] offset;
    wire                     offset_fit;
    wire [   `ATW_IVL_W-1:0] relay_corr;
    wire                     post_sync;
    wire                     post_fu;
    wire [           PW-1:0] post_port;
    wire [          DIW-1:0] post_dom;
    wire [              3:0] post_slot;
    wire [             15:0] post_seq;
    wire [   `ATW_IVL_W-1:0] post_corr;
    wire [  `ATW_BODY_W-1:0] post_body;
    wire                     post_one_step;
    wire                     post_origin_now;
    wire [    `ATW_TS_W-1:0] post_ref;
    wire [  `ATW_RATE_W-1:0] post_rate;
    wire [           NP-1:0] fu_busy_next;
    wire                     body_busy;

    // Decode roles into a register. The role input feeds the pairing and timer logic of
    // every domain, too deep for the input's share of the cycle, so the engine follows a
    // role change one cycle late.
    always @(*) begin : role_decode
        integer d;
        integer p;

        slave_valid_next = {ND{1'b0}};
        slave_port_next  = {ND * PW{1'b0}};
        master_role_next = {NDP{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            for (p = NP - 1; p >= 0; p = p - 1) begin
                if (role[(d*NP+p)*`ATW_ROLE_W+:`ATW_ROLE_W] == `ATW_ROLE_SLAVE) begin
                    slave_valid_next[d]       = 1'b1;
                    slave_port_next[d*PW+:PW] = p[PW-1:0];
                end
                master_role_next[d*NP+p] =
                    (role[(d*NP+p)*`ATW_ROLE_W+:`ATW_ROLE_W] == `ATW_ROLE_MASTER);
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            slave_valid_reg <= {ND{1'b0}};
            slave_port_reg  <= {ND * PW{1'b0}};
            master_role_reg <= {NDP{1'b0}};
        end else begin
            slave_valid_reg <= slave_valid_next;
            slave_port_reg  <= slave_port_next;
            master_role_reg <= master_role_next;
        end
    end

    assign slave_valid = slave_valid_reg;
    assign slave_port  = slave_port_reg;

    // Master ports that may send
    always @(*) begin : master_decode
        integer d;
        integer p;

        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                master_mask[d*NP+p] = master_role_reg[d*NP+p] && as_capable[p] && !port_rst_reg[p];
            end
        end
    end

    // oneStepTxOper per domain and port
    assign one_step_oper = {ND{cfg_one_step_tx}} & nbr_one_step_rx;

    assign work_req = {timer_any, sync_pick_valid, fu_pick_valid};
    assign item_flags = item_desc[`ATW_DS_FLAGS];
    assign item_body = {
        item_desc[`ATW_DS_GM_FREQ],
        item_desc[`ATW_DS_GM_PHASE],
        item_desc[`ATW_DS_GM_TBI],
        item_desc[`ATW_DS_CSRO],
        item_desc[`ATW_DS_ORIGIN]
    };

    atw_eng_front #(
        .NUM_PORTS (NP),
        .NUM_WORK  (NUM_WORK),
        .DESC_W    (`ATW_DS_W),
        .DESC_WORDS(`ATW_DS_WORDS)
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
        .work_req         (work_req),
        .m_item_valid     (item_valid),
        .m_item_ready     (item_ready),
        .m_item_kind      (item_kind),
        .m_item_port      (item_port),
        .m_item_desc      (item_desc),
        .m_item_rec       (item_rec),
        .m_item_stale     (item_stale)
    );

    atw_sync_slave #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND)
    ) u_slave (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst_reg),
        .dom_rst        (dom_rst_reg),
        .dom_step_epoch (dom_step_epoch),
        .is_gm          (is_gm),
        .slave_valid    (slave_valid),
        .slave_port     (slave_port),
        .cfg_interval   (cfg_interval),
        .cfg_timeout    (cfg_timeout),
        .cmd_dom        (slv_cmd_dom),
        .cmd_accept     (slv_accept),
        .cmd_fu_match   (slv_fu_match),
        .cmd_rx_timeout (slv_rx_timeout),
        .cmd_pend_expire(slv_pend_expire),
        .cmd_gm_tick    (slv_gm_tick),
        .acc_seq        (item_desc[`ATW_DS_SEQ]),
        .acc_port       (item_port),
        .acc_two_step   (item_flags[`ATW_FLAG_TWO_STEP]),
        .acc_step       (item_desc[`ATW_DS_STEP_EPOCH]),
        .rd_dom         (slv_rd_dom),
        .rd_last_valid  (slv_last_valid),
        .rd_last_seq    (slv_last_seq),
        .rd_pend_valid  (slv_pend_valid),
        .rd_pend_seq    (slv_pend_seq),
        .rd_pend_port   (slv_pend_port),
        .rd_step_fresh  (slv_step_fresh),
        .timer_any      (timer_any),
        .timer_dom      (timer_dom),
        .timer_rx       (timer_rx),
        .timer_pend     (timer_pend),
        .sync_loss      (sync_loss),
        .last_valid     (last_valid),
        .last_seq       (last_seq)
    );

    atw_sync_relay #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND)
    ) u_relay (
        .clk               (clk),
        .rst_n             (rst_n),
        .port_rst          (port_rst_reg),
        .dom_rst           (dom_rst_reg),
        .one_step_oper     (one_step_oper),
        .sync_busy_next    (sync_busy_next),
        .fu_busy_next      (fu_busy_next),
        .cmd_dom           (rly_cmd_dom),
        .cmd_post          (rly_post),
        .cmd_post_gm       (rly_post_gm),
        .cmd_post_mask     (rly_post_mask),
        .cmd_context_clear (rly_context_clear),
        .cmd_publish       (rly_publish),
        .pub_rate          (rly_pub_rate),
        .cmd_dp            (rly_cmd_dp),
        .cmd_sync_sent     (rly_sync_sent),
        .cmd_sync_one_step (rly_sync_one_step),
        .cmd_rec_in        (rly_rec_in),
        .cmd_fu_sent       (rly_fu_sent),
        .rd_dp             (rly_rd_dp),
        .rd_state          (rly_state),
        .rd_gm             (rly_gm),
        .rd_seq            (rly_seq),
        .rd_slot           (rly_slot),
        .rd_dom            (rly_rd_dom),
        .rd_context_ready  (rly_context_ready),
        .rd_rate           (rly_rate),
        .sync_pick_valid   (sync_pick_valid),
        .sync_pick_dom     (sync_pick_dom),
        .sync_pick_port    (sync_pick_port),
        .sync_pick_one_step(sync_pick_one_step),
        .fu_pick_valid     (fu_pick_valid),
        .fu_pick_dom       (fu_pick_dom),
        .fu_pick_port      (fu_pick_port),
        .rate_ratio        (dom_rate_ratio)
    );

    atw_sync_seq #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND),
        .NUM_KINDS  (NUM_KINDS),
        .TLV_W      (TLV_W),
        .NUM_CNT    (NUM_CNT)
    ) u_seq (
        .clk               (clk),
        .rst_n             (rst_n),
        .port_rst          (port_rst_reg),
        .port_epoch        (port_epoch_reg),
        .dom_rst           (dom_rst_reg),
        .dom_epoch         (dom_epoch_reg),
        .sample_dom_rst    (dom_rst),
        .sample_dom_epoch  (dom_epoch),
        .dom_step_epoch    (dom_step_epoch),
        .cfg_relay         (cfg_relay),
        .cfg_sample        (cfg_sample),
        .is_gm             (is_gm),
        .slave_valid       (slave_valid),
        .slave_port        (slave_port),
        .master_mask       (master_mask),
        .item_valid        (item_valid),
        .item_ready        (item_ready),
        .item_kind         (item_kind),
        .item_port         (item_port),
        .item_desc         (item_desc),
        .item_rec          (item_rec),
        .item_stale        (item_stale),
        .st_start          (st_start),
        .st_start_entry    (st_start_entry),
        .st_start_slave    (st_start_slave),
        .st_start_context  (st_start_context),
        .st_dom            (st_dom),
        .st_port           (st_port),
        .st_start_ready    (st_start_ready),
        .st_loaded         (st_loaded),
        .st_rec_ready      (st_rec_ready),
        .slv_cmd_dom       (slv_cmd_dom),
        .slv_accept        (slv_accept),
        .slv_fu_match      (slv_fu_match),
        .slv_rx_timeout    (slv_rx_timeout),
        .slv_pend_expire   (slv_pend_expire),
        .slv_gm_tick       (slv_gm_tick),
        .slv_rd_dom        (slv_rd_dom),
        .slv_last_valid    (slv_last_valid),
        .slv_last_seq      (slv_last_seq),
        .slv_last_src      (slv_src),
        .slv_pend_valid    (slv_pend_valid),
        .slv_pend_seq      (slv_pend_seq),
        .slv_pend_src      (slv_src),
        .slv_pend_port     (slv_pend_port),
        .slv_pend_step     (slv_pend_step),
        .slv_step_fresh    (slv_step_fresh),
        .timer_any         (timer_any),
        .timer_dom         (timer_dom),
        .timer_rx          (timer_rx),
        .timer_pend        (timer_pend),
        .sync_loss         (sync_loss),
        .rly_cmd_dom       (rly_cmd_dom),
        .rly_post          (rly_post),
        .rly_post_gm       (rly_post_gm),
        .rly_post_mask     (rly_post_mask),
        .rly_context_clear (rly_context_clear),
        .rly_publish       (rly_publish),
        .rly_cmd_dp        (rly_cmd_dp),
        .rly_sync_sent     (rly_sync_sent),
        .rly_sync_one_step (rly_sync_one_step),
        .rly_rec_in        (rly_rec_in),
        .rly_rec_ts        (rly_rec_ts),
        .rly_fu_sent       (rly_fu_sent),
        .rly_rd_dp         (rly_rd_dp),
        .rly_state         (rly_state),
        .rly_gm            (rly_gm),
        .rly_seq           (rly_seq),
        .rly_slot          (rly_slot),
        .rly_ts            (rly_ts),
        .rly_rd_dom        (rly_rd_dom),
        .rly_context_ready (rly_context_ready),
        .rly_rate          (rly_rate),
        .rly_origin        (rly_origin),
        .rly_corr          (rly_corr),
        .rly_tlv           (rly_tlv),
        .rly_ref           (rly_ref),
        .sync_pick_valid   (sync_pick_valid),
        .sync_pick_dom     (sync_pick_dom),
        .sync_pick_port    (sync_pick_port),
        .sync_pick_one_step(sync_pick_one_step),
        .fu_pick_valid     (fu_pick_valid),
        .fu_pick_dom       (fu_pick_dom),
        .fu_pick_port      (fu_pick_port),
        .calc_load         (calc_load),
        .calc_load_fu_corr (calc_load_fu_corr),
        .calc_step_up      (calc_step_up),
        .calc_step_rate    (calc_step_rate),
        .calc_step_link    (calc_step_link),
        .calc_step_sum     (calc_step_sum),
        .calc_step_total   (calc_step_total),
        .calc_step_parts   (calc_step_parts),
        .calc_step_span    (calc_step_span),
        .calc_step_resid   (calc_step_resid),
        .calc_step_relay   (calc_step_relay),
        .job_port          (job_port),
        .job_dom           (job_dom),
        .job_epoch         (job_epoch),
        .mul_free          (mul_free),
        .mul_done          (mul_done),
        .offset            (offset),
        .offset_fit        (offset_fit),
        .relay_corr        (relay_corr),
        .sync_busy         (sync_valid | {NP{body_busy}}),
        .fu_busy           (fu_valid | {NP{body_busy}}),
        .post_sync         (post_sync),
        .post_fu           (post_fu),
        .post_port         (post_port),
        .post_dom          (post_dom),
        .post_slot         (post_slot),
        .post_seq          (post_seq),
        .post_corr         (post_corr),
        .post_body         (post_body),
        .post_one_step     (post_one_step),
        .post_origin_now   (post_origin_now),
        .post_ref          (post_ref),
        .post_rate         (post_rate),
        .smp_valid         (smp_valid),
        .smp_data          (smp_data),
        .smp_ready         (smp_ready),
        .count_inc         (count_inc),
        .irq_event         (irq_event)
    );

    atw_sync_store #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND),
        .TLV_W      (TLV_W)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .port_rst      (port_rst_reg),
        .port_epoch    (port_epoch_reg),
        .dom_rst       (dom_rst_reg),
        .dom_epoch     (dom_epoch_reg),
        .start         (st_start),
        .start_entry   (st_start_entry),
        .start_slave   (st_start_slave),
        .start_context (st_start_context),
        .start_dom     (st_dom),
        .start_port    (st_port),
        .start_ready   (st_start_ready),
        .loaded        (st_loaded),
        .rec_write     (rly_rec_in),
        .rec_dom       (st_dom),
        .rec_port      (item_port),
        .rec_ts        (rly_rec_ts),
        .rec_ready     (st_rec_ready),
        .accept        (slv_accept),
        .acc_src       (item_desc[`ATW_DS_SRC_ID]),
        .acc_t_local   (item_desc[`ATW_DS_TS_LOCAL]),
        .acc_t_dom     (item_desc[`ATW_DS_TS_DOM]),
        .acc_step      (item_desc[`ATW_DS_STEP_EPOCH]),
        .acc_corr      (item_desc[`ATW_DS_CORR]),
        .publish       (rly_publish),
        .pub_dom       (job_dom),
        .pub_epoch     (job_epoch),
        .pub_origin    (rly_pub_origin),
        .pub_corr      (rly_pub_corr),
        .pub_tlv       (rly_pub_tlv),
        .pub_ref       (rly_pub_ref),
        .entry_ts      (rly_ts),
        .slave_src     (slv_src),
        .slave_t_local (slv_pend_t_local),
        .slave_t_dom   (slv_pend_t_dom),
        .slave_step    (slv_pend_step),
        .slave_corr    (slv_pend_corr),
        .context_origin(rly_origin),
        .context_corr  (rly_corr),
        .context_tlv   (rly_tlv),
        .context_ref   (rly_ref)
    );

    atw_sync_calc #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND),
        .TLV_W      (TLV_W)
    ) u_calc (
        .clk            (clk),
        .rst_n          (rst_n),
        .link_delay     (link_delay),
        .nrr            (nrr),
        .load           (calc_load),
        .load_body      (item_body),
        .load_fu_corr   (calc_load_fu_corr),
        .step_up        (calc_step_up),
        .step_rate      (calc_step_rate),
        .step_link      (calc_step_link),
        .step_sum       (calc_step_sum),
        .step_total     (calc_step_total),
        .step_parts     (calc_step_parts),
        .step_span      (calc_step_span),
        .step_resid     (calc_step_resid),
        .step_relay     (calc_step_relay),
        .job_port       (job_port),
        .job_dom        (job_dom),
        .job_epoch      (job_epoch),
        .pend_corr      (slv_pend_corr),
        .pend_t_local   (slv_pend_t_local),
        .pend_t_dom     (slv_pend_t_dom),
        .rly_ts         (rly_ts),
        .rly_ref        (rly_ref),
        .rly_corr       (rly_corr),
        .rly_rate       (rly_rate),
        .mul_free       (mul_free),
        .mul_done       (mul_done),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .rate           (rly_pub_rate),
        .origin         (rly_pub_origin),
        .corr_sum       (rly_pub_corr),
        .tlv            (rly_pub_tlv),
        .upstream_tx    (rly_pub_ref),
        .offset         (offset),
        .offset_fit     (offset_fit),
        .relay_corr     (relay_corr)
    );

    atw_sync_tx #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND)
    ) u_tx (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst_reg),
        .port_epoch       (port_epoch_reg),
        .dom_epoch        (dom_epoch_reg),
        .dom_step_epoch   (dom_step_epoch),
        .cfg_dom_number   (cfg_dom_number),
        .cfg_dom_major_sdo(cfg_dom_major_sdo),
        .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
        .cfg_log_interval (cfg_log_interval),
        .post_sync        (post_sync),
        .post_fu          (post_fu),
        .post_port        (post_port),
        .post_dom         (post_dom),
        .post_slot        (post_slot),
        .post_seq         (post_seq),
        .post_corr        (post_corr),
        .post_body        (post_body),
        .post_one_step    (post_one_step),
        .post_origin_now  (post_origin_now),
        .post_ref         (post_ref),
        .post_rate        (post_rate),
        .sync_valid       (sync_valid),
        .sync_data        (sync_data),
        .sync_ready       (sync_ready),
        .fu_valid         (fu_valid),
        .fu_data          (fu_data),
        .fu_ready         (fu_ready),
        .sync_busy_next   (sync_busy_next),
        .fu_busy_next     (fu_busy_next),
        .body_busy        (body_busy),
        .body_valid       (body_valid),
        .body_port        (body_port),
        .body_data        (body_data),
        .body_ready       (body_ready)
    );

    // Count Sync and Follow_Up requests taken, per domain
    always @(*) begin : transmit_count
        integer          d;
        integer          p;
        /* verilator lint_off UNUSEDSIGNAL */
        reg     [QW-1:0] sync_request;
        reg     [QW-1:0] fu_request;
        /* verilator lint_on UNUSEDSIGNAL */

        tx_sync_count = {ND * 4{1'b0}};
        tx_fu_count   = {ND * 4{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                sync_request = sync_data[p*QW+:QW];
                fu_request   = fu_data[p*QW+:QW];
                if (sync_valid[p] && sync_ready[p] && (sync_request[`ATW_Q_DOM] == d[DOMW-1:0])) begin
                    tx_sync_count[d*4+:4] = tx_sync_count[d*4+:4] + 4'd1;
                end
                if (fu_valid[p] && fu_ready[p] && (fu_request[`ATW_Q_DOM] == d[DOMW-1:0])) begin
                    tx_fu_count[d*4+:4] = tx_fu_count[d*4+:4] + 4'd1;
                end
            end
        end
    end

    // Status words
    always @(*) begin : status
        integer d;

        for (d = 0; d < ND; d = d + 1) begin
            slave_status[d*32+:32] = {
                21'd0,
                is_gm[d],
                sync_loss[d],
                slave_valid[d],
                5'd0,
                {(`ATW_PORT_W - PW) {1'b0}},
                slave_port[d*PW+:PW]
            };
            last_seq_status[d*32+:32] = {15'd0, last_valid[d], last_seq[d*16+:16]};
        end
    end

    atw_sync_regs #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND),
        .NUM_CNT    (NUM_CNT),
        .CNT_TX_SYNC(CNT_TX_SYNC),
        .CNT_TX_FU  (CNT_TX_FU)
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
        .tx_sync_count   (tx_sync_count),
        .tx_fu_count     (tx_fu_count),
        .rate_ratio      (dom_rate_ratio),
        .slave_status    (slave_status),
        .last_seq_status (last_seq_status),
        .one_step_oper   (one_step_oper),
        .cfg_relay       (cfg_relay),
        .cfg_sample      (cfg_sample),
        .cfg_interval    (cfg_interval),
        .cfg_log_interval(cfg_log_interval),
        .cfg_timeout     (cfg_timeout),
        .cfg_one_step_tx (cfg_one_step_tx),
        .cfg_one_step_rx (one_step_rx_cfg)
    );

endmodule
