// Atwater-PTP sync sequencer

`include "atw_defs.vh"

module atw_sync_seq #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter NUM_KINDS    = 5,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter DOM_INDEX_W  = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1,
    parameter DP_INDEX_W   = (NUM_DOMAINS * NUM_PORTS > 1) ? $clog2(NUM_DOMAINS * NUM_PORTS) : 1,
    parameter TLV_W        = 144,
    parameter NUM_CNT      = 10
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [             NUM_DOMAINS-1:0] sample_dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] sample_dom_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [             NUM_DOMAINS-1:0] cfg_relay,
    input wire [             NUM_DOMAINS-1:0] cfg_sample,
    input wire [             NUM_DOMAINS-1:0] is_gm,
    input wire [             NUM_DOMAINS-1:0] slave_valid,
    input wire [NUM_DOMAINS*PORT_INDEX_W-1:0] slave_port,
    input wire [   NUM_DOMAINS*NUM_PORTS-1:0] master_mask,

    // Engine front end
    input  wire                    item_valid,
    output wire                    item_ready,
    input  wire [   NUM_KINDS-1:0] item_kind,
    input  wire [PORT_INDEX_W-1:0] item_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ATW_DS_W-1:0] item_desc,
    input  wire [  `ATW_REC_W-1:0] item_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    item_stale,

    // Record store
    output wire                    st_start,
    output wire                    st_start_entry,
    output wire                    st_start_slave,
    output wire                    st_start_context,
    output wire [ DOM_INDEX_W-1:0] st_dom,
    output wire [PORT_INDEX_W-1:0] st_port,
    input  wire                    st_start_ready,
    input  wire                    st_loaded,
    input  wire                    st_rec_ready,

    // Slave-side state
    output reg  [  DOM_INDEX_W-1:0] slv_cmd_dom,
    output reg                      slv_accept,
    output reg                      slv_fu_match,
    output reg                      slv_rx_timeout,
    output reg                      slv_pend_expire,
    output reg                      slv_gm_tick,
    output wire [  DOM_INDEX_W-1:0] slv_rd_dom,
    input  wire                     slv_last_valid,
    input  wire [             15:0] slv_last_seq,
    input  wire [`ATW_PORTID_W-1:0] slv_last_src,
    input  wire                     slv_pend_valid,
    input  wire [             15:0] slv_pend_seq,
    input  wire [`ATW_PORTID_W-1:0] slv_pend_src,
    input  wire [ PORT_INDEX_W-1:0] slv_pend_port,
    input  wire [ `ATW_EPOCH_W-1:0] slv_pend_step,
    input  wire                     slv_step_fresh,
    input  wire                     timer_any,
    input  wire [  DOM_INDEX_W-1:0] timer_dom,
    input  wire                     timer_rx,
    input  wire                     timer_pend,
    input  wire [  NUM_DOMAINS-1:0] sync_loss,

    // Relay state
    output reg  [ DOM_INDEX_W-1:0] rly_cmd_dom,
    output reg                     rly_post,
    output reg                     rly_post_gm,
    output reg  [   NUM_PORTS-1:0] rly_post_mask,
    output reg                     rly_context_clear,
    output reg                     rly_publish,
    output reg  [  DP_INDEX_W-1:0] rly_cmd_dp,
    output reg                     rly_sync_sent,
    output reg                     rly_sync_one_step,
    output reg                     rly_rec_in,
    output reg  [   `ATW_TS_W-1:0] rly_rec_ts,
    output reg                     rly_fu_sent,
    output wire [  DP_INDEX_W-1:0] rly_rd_dp,
    input  wire [             1:0] rly_state,
    input  wire                    rly_gm,
    input  wire [            15:0] rly_seq,
    input  wire [             3:0] rly_slot,
    input  wire [   `ATW_TS_W-1:0] rly_ts,
    output wire [ DOM_INDEX_W-1:0] rly_rd_dom,
    input  wire                    rly_context_ready,
    input  wire [ `ATW_RATE_W-1:0] rly_rate,
    input  wire [  `ATW_WTS_W-1:0] rly_origin,
    input  wire [  `ATW_IVL_W-1:0] rly_corr,
    input  wire [       TLV_W-1:0] rly_tlv,
    input  wire [   `ATW_TS_W-1:0] rly_ref,
    input  wire                    sync_pick_valid,
    input  wire [ DOM_INDEX_W-1:0] sync_pick_dom,
    input  wire [PORT_INDEX_W-1:0] sync_pick_port,
    input  wire                    sync_pick_one_step,
    input  wire                    fu_pick_valid,
    input  wire [ DOM_INDEX_W-1:0] fu_pick_dom,
    input  wire [PORT_INDEX_W-1:0] fu_pick_port,

    // Arithmetic
    output reg                     calc_load,
    output reg  [  `ATW_IVL_W-1:0] calc_load_fu_corr,
    output wire                    calc_step_up,
    output wire                    calc_step_rate,
    output wire                    calc_step_link,
    output wire                    calc_step_sum,
    output wire                    calc_step_total,
    output wire                    calc_step_parts,
    output wire                    calc_step_span,
    output wire                    calc_step_resid,
    output wire                    calc_step_relay,
    output wire [PORT_INDEX_W-1:0] job_port,
    output wire [ DOM_INDEX_W-1:0] job_dom,
    output wire [`ATW_EPOCH_W-1:0] job_epoch,
    input  wire                    mul_free,
    input  wire                    mul_done,
    input  wire [ `ATW_TIME_W-1:0] offset,
    input  wire                    offset_fit,
    input  wire [  `ATW_IVL_W-1:0] relay_corr,

    // TX requests
    input  wire [   NUM_PORTS-1:0] sync_busy,
    input  wire [   NUM_PORTS-1:0] fu_busy,
    output reg                     post_sync,
    output reg                     post_fu,
    output reg  [PORT_INDEX_W-1:0] post_port,
    output reg  [ DOM_INDEX_W-1:0] post_dom,
    output reg  [             3:0] post_slot,
    output reg  [            15:0] post_seq,
    output reg  [  `ATW_IVL_W-1:0] post_corr,
    output reg  [ `ATW_BODY_W-1:0] post_body,
    output reg                     post_one_step,
    output reg                     post_origin_now,
    output reg  [   `ATW_TS_W-1:0] post_ref,
    output reg  [ `ATW_RATE_W-1:0] post_rate,

    // Servo samples, counters and interrupts
    output wire                           smp_valid,
    output wire [         `ATW_SMP_W-1:0] smp_data,
    input  wire                           smp_ready,
    output wire [NUM_DOMAINS*NUM_CNT-1:0] count_inc,
    output wire [         `ATW_IRQ_W-1:0] irq_event
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam PW = PORT_INDEX_W;
    localparam DIW = DOM_INDEX_W;
    localparam DPW = DP_INDEX_W;
    localparam DOMW = `ATW_DOM_W;
    localparam EW = `ATW_EPOCH_W;
    localparam TW = `ATW_TS_W;
    localparam IW = `ATW_IVL_W;
    localparam RTW = `ATW_RATE_W;
    localparam BW = `ATW_BODY_W;

    // Item kinds of the front end
    localparam KIND_REC = 0;
    localparam KIND_DESC = 1;
    localparam KIND_FU = 2;
    localparam KIND_SYNC = 3;
    localparam KIND_TIMER = 4;

    // Counters per domain
    localparam CNT_RX_SYNC = 0;
    localparam CNT_RX_FU = 1;
    localparam CNT_DISCARD_STALE = 2;
    localparam CNT_FU_NO_MATCH = 3;
    localparam CNT_RECEIPT_TIMEOUT = 4;
    localparam CNT_REC_MISMATCH = 7;
    localparam CNT_SAMPLES = 8;
    localparam CNT_FU_TIMEOUT = 9;

    // Sequencer states
    localparam [3:0] S_IDLE = 4'd0;
    localparam [3:0] S_MUL_WAIT = 4'd1;
    localparam [3:0] S_UP_MUL = 4'd2;
    localparam [3:0] S_RATE_MUL = 4'd3;
    localparam [3:0] S_LINK_MUL = 4'd4;
    localparam [3:0] S_LINK_SUM = 4'd5;
    localparam [3:0] S_TOTAL = 4'd6;
    localparam [3:0] S_SAMPLE = 4'd7;
    localparam [3:0] S_NORMAL = 4'd8;
    localparam [3:0] S_PUBLISH = 4'd9;
    localparam [3:0] S_RL_PARTS = 4'd10;
    localparam [3:0] S_RL_SPAN = 4'd11;
    localparam [3:0] S_RL_RESID = 4'd12;
    localparam [3:0] S_RL_MUL = 4'd13;
    localparam [3:0] S_RL_POST = 4'd14;
    localparam [3:0] S_LOAD = 4'd15;

    // Relay entry states
    localparam [1:0] DP_SYNC_DUE = 2'd1;
    localparam [1:0] DP_WAIT_REC = 2'd2;
    localparam [1:0] DP_REC_IN = 2'd3;

    reg  [              3:0] state_reg;
    reg  [              3:0] state_next;
    reg  [              3:0] after_mul_reg;
    reg  [              3:0] after_mul_next;
    reg  [          DIW-1:0] job_dom_reg;
    reg  [          DIW-1:0] job_dom_next;
    reg  [           PW-1:0] job_port_reg;
    reg  [           PW-1:0] job_port_next;
    reg  [           EW-1:0] job_epoch_reg;
    reg  [           EW-1:0] job_epoch_next;

    reg                      smp_valid_reg;
    reg                      smp_valid_next;
    reg  [   `ATW_SMP_W-1:0] smp_data_reg;
    reg  [   `ATW_SMP_W-1:0] smp_data_next;
    reg                      smp_post;
    reg  [   ND*NUM_CNT-1:0] count_inc_reg;
    reg  [   ND*NUM_CNT-1:0] count_inc_next;
    reg  [   `ATW_IRQ_W-1:0] irq_event_reg;
    reg  [   `ATW_IRQ_W-1:0] irq_event_next;

    wire                     take;
    reg                      item_moved_reg;
    wire [`ATW_HANDLE_W-1:0] rec_handle;
    wire [         DOMW-1:0] rec_dom;
    wire [          DIW-1:0] rec_di;
    wire                     rec_dom_ok;
    wire                     rec_match;
    wire [         DOMW-1:0] desc_dom;
    wire [          DIW-1:0] desc_di;
    wire [              3:0] desc_type;
    wire [             15:0] desc_seq;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [             15:0] desc_flags;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [             15:0] desc_seq_step;
    wire [`ATW_PORTID_W-1:0] desc_src;
    wire                     desc_live;
    wire                     desc_from_slave;
    wire                     desc_newer;
    wire                     desc_two_step;
    wire                     fu_matches;
    wire                     pair_start;
    wire                     relay_start;
    wire                     job_dom_live;
    wire                     sample_dom_live;
    wire                     loaded_take;
    wire                     sync_sel_valid;
    wire [          DIW-1:0] sync_sel_dom;
    wire [           PW-1:0] sync_sel_port;
    wire                     sync_sel_one_step;
    wire [          DPW-1:0] sync_sel_dp;
    wire                     start_entry;
    wire                     start_slave;
    wire                     start_context;
    wire                     start_any;
    wire                     rec_room;
    reg                      job_one_step_reg;
    reg                      job_one_step_next;
    wire                     smp_fresh;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [         DOMW-1:0] smp_dom;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [          DIW-1:0] smp_di;
    wire [          DPW-1:0] rec_dp;
    wire [          DPW-1:0] sync_pick_dp;
    wire [          DPW-1:0] fu_pick_dp;
    wire [          DPW-1:0] job_dp;

    function automatic [DPW-1:0] dp_index;
        input [DIW-1:0] dom;
        input [PW-1:0] port;
        /* verilator lint_off UNUSEDSIGNAL */
        integer value;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            value    = {{(32 - DIW) {1'b0}}, dom} * NP + {{(32 - PW) {1'b0}}, port};
            dp_index = value[DPW-1:0];
        end
    endfunction

    function automatic [EW-1:0] port_epoch_of;
        input [PW-1:0] index;
        begin
            port_epoch_of = port_epoch[index*EW+:EW];
        end
    endfunction

    function automatic [EW-1:0] dom_epoch_of;
        input [DIW-1:0] index;
        begin
            dom_epoch_of = dom_epoch[index*EW+:EW];
        end
    endfunction

    function automatic [EW-1:0] sample_epoch_of;
        input [DIW-1:0] index;
        begin
            sample_epoch_of = sample_dom_epoch[index*EW+:EW];
        end
    endfunction

    function automatic [EW-1:0] step_epoch_of;
        input [DIW-1:0] index;
        begin
            step_epoch_of = dom_step_epoch[index*EW+:EW];
        end
    endfunction

    // Keep a port reset of the offered item until it is taken. A job can hold the item
    // longer than sixteen reset pulses take, and the epoch would match again.
    wire item_moved_next = item_valid && !take && (item_moved_reg || port_rst[item_port]);

    // Take an item that needs no record at once, others once their records are in
    assign take = item_valid && item_ready;
    assign loaded_take = take && (state_reg == S_LOAD);

    // Decode the record
    assign rec_handle = item_rec[`ATW_R_HANDLE];
    assign rec_dom = rec_handle[`ATW_H_DOM];
    assign rec_di = rec_dom[DIW-1:0];
    assign rec_dom_ok = ({30'd0, rec_dom} < ND);
    assign rec_dp = dp_index(rec_di, item_port);
    assign sync_pick_dp = dp_index(sync_pick_dom, sync_pick_port);
    assign fu_pick_dp = dp_index(fu_pick_dom, fu_pick_port);
    assign job_dp = dp_index(job_dom_reg, job_port_reg);

    assign rec_match = rec_dom_ok
        && (rec_handle[`ATW_H_ENG] == `ATW_ENG_SYNC)
        && (rec_handle[`ATW_H_TYPE] == `ATW_MSG_SYNC)
        && (rly_state == DP_WAIT_REC)
        && (rec_handle[`ATW_H_SLOT] == rly_slot)
        && (item_rec[`ATW_R_SEQ] == rly_seq)
        && (item_rec[`ATW_R_PORT_EPOCH] == port_epoch_of(
        item_port
    )) && (item_rec[`ATW_R_DOM_EPOCH] == dom_epoch_of(
        rec_di
    )) && !port_rst[item_port] && !item_moved_reg && !item_stale && !dom_rst[rec_di];

    // Decode the descriptor
    assign desc_dom = item_desc[`ATW_DS_DOM];
    assign desc_di = desc_dom[DIW-1:0];
    assign desc_type = item_desc[`ATW_DS_TYPE];
    assign desc_seq = item_desc[`ATW_DS_SEQ];
    assign desc_flags = item_desc[`ATW_DS_FLAGS];
    assign desc_two_step = desc_flags[`ATW_FLAG_TWO_STEP];
    assign desc_src = item_desc[`ATW_DS_SRC_ID];
    assign desc_live = (item_desc[`ATW_DS_DOM_EPOCH] == dom_epoch_of(
        desc_di
    )) && !dom_rst[desc_di] && (item_desc[`ATW_DS_PORT_EPOCH] == port_epoch_of(
        item_port
    )) && !port_rst[item_port] && !item_moved_reg && ({30'd0, desc_dom} < ND);
    assign desc_from_slave = slave_valid[desc_di] && (slave_port[desc_di*PW+:PW] == item_port)
        && !is_gm[desc_di];
    assign desc_seq_step = desc_seq - slv_last_seq;
    assign desc_newer = !slv_last_valid || (desc_src != slv_last_src)
        || ((desc_seq_step != 16'd0) && !desc_seq_step[15]);
    assign fu_matches = slv_pend_valid && (desc_seq == slv_pend_seq)
        && (desc_src == slv_pend_src) && (item_port == slv_pend_port);

    // Start a pair for a matching Follow_Up or a one-step Sync, a relay for a Follow_Up due
    assign pair_start = take && item_kind[KIND_DESC] && desc_live && desc_from_slave
        && (((desc_type == `ATW_MSG_SYNC) && desc_newer && !desc_two_step)
            || ((desc_type == `ATW_MSG_FOLLOW_UP) && fu_matches));
    assign relay_start = loaded_take && item_kind[KIND_FU] && (rly_state == DP_REC_IN)
        && !fu_busy[job_port_reg] && !rly_gm && rly_context_ready;

    // Records each item kind reads
    assign start_entry = item_kind[KIND_FU] && fu_pick_valid;
    assign start_slave = item_kind[KIND_DESC] && desc_live;
    assign start_context = (item_kind[KIND_FU] && fu_pick_valid && !rly_gm)
        || (item_kind[KIND_SYNC] && sync_pick_valid && sync_pick_one_step && !rly_gm);
    assign start_any = start_entry || start_slave || start_context;
    assign st_start = item_valid && (state_reg == S_IDLE) && start_any && st_start_ready;
    assign st_start_entry = start_entry;
    assign st_start_slave = start_slave;
    assign st_start_context = start_context;
    assign st_dom = item_kind[KIND_REC] ? rec_di : item_kind[KIND_DESC] ? desc_di
        : item_kind[KIND_SYNC] ? sync_pick_dom : fu_pick_dom;
    assign st_port = item_kind[KIND_SYNC] ? sync_pick_port
        : item_kind[KIND_FU] ? fu_pick_port : item_port;

    // A matching record waits while the entry word of another relay entry is written back
    assign rec_room = !item_kind[KIND_REC] || !rec_match || st_rec_ready;

    // Sync requests come from the pick, or from the job once its context is in
    assign sync_sel_valid = (state_reg == S_LOAD) || sync_pick_valid;
    assign sync_sel_dom = (state_reg == S_LOAD) ? job_dom_reg : sync_pick_dom;
    assign sync_sel_port = (state_reg == S_LOAD) ? job_port_reg : sync_pick_port;
    assign sync_sel_one_step = (state_reg == S_LOAD) ? job_one_step_reg : sync_pick_one_step;
    assign sync_sel_dp = (state_reg == S_LOAD) ? job_dp : sync_pick_dp;

    // Read ports follow the item while idle and the job otherwise
    assign slv_rd_dom = (state_reg == S_IDLE) ? desc_di : job_dom_reg;
    assign rly_rd_dp = (state_reg != S_IDLE) ? job_dp
        : item_kind[KIND_REC] ? rec_dp : item_kind[KIND_SYNC] ? sync_pick_dp : fu_pick_dp;
    assign rly_rd_dom = (state_reg != S_IDLE) ? job_dom_reg
        : item_kind[KIND_SYNC] ? sync_pick_dom : fu_pick_dom;

    // A job lasts at most 3 x (NUM_PORTS + 2) + 24 cycles from its take, and sixteen domain
    // resets need sixteen APB writes that set a reset bit, at least 211 cycles
    assign job_dom_live = (job_epoch_reg == dom_epoch_of(job_dom_reg)) && !dom_rst[job_dom_reg];
    assign sample_dom_live = (job_epoch_reg == sample_epoch_of(
        job_dom_reg
    )) && !sample_dom_rst[job_dom_reg];

    // Turn items and steps into commands
    always @(*) begin : dispatch
        slv_cmd_dom = job_dom_reg;
        slv_accept = 1'b0;
        slv_fu_match = 1'b0;
        slv_rx_timeout = 1'b0;
        slv_pend_expire = 1'b0;
        slv_gm_tick = 1'b0;
        rly_cmd_dom = job_dom_reg;
        rly_post = 1'b0;
        rly_post_gm = 1'b0;
        rly_post_mask = {NP{1'b0}};
        rly_context_clear = 1'b0;
        rly_publish = 1'b0;
        rly_cmd_dp = job_dp;
        rly_sync_sent = 1'b0;
        rly_sync_one_step = 1'b0;
        rly_rec_in = 1'b0;
        rly_rec_ts = item_rec[`ATW_R_TS_LOCAL];
        rly_fu_sent = 1'b0;
        calc_load = pair_start;
        calc_load_fu_corr = (desc_type == `ATW_MSG_FOLLOW_UP) ? item_desc[`ATW_DS_CORR] : {IW{1'b0}};
        post_sync = 1'b0;
        post_fu = 1'b0;
        post_port = job_port_reg;
        post_dom = job_dom_reg;
        post_slot = rly_slot;
        post_seq = rly_seq;
        post_corr = relay_corr;
        post_body = {rly_tlv, rly_rate, rly_origin};
        post_one_step = 1'b0;
        post_origin_now = 1'b0;
        post_ref = {TW{1'b0}};
        post_rate = {RTW{1'b0}};
        smp_post = 1'b0;
        count_inc_next = {ND * NUM_CNT{1'b0}};
        irq_event_next = {`ATW_IRQ_W{1'b0}};

        // Count a sample taken by the servo
        if (smp_valid_reg && smp_fresh && smp_ready) begin
            count_inc_next[smp_di*NUM_CNT+CNT_SAMPLES] = 1'b1;
        end

        // Two-step record of a Sync
        if (take && item_kind[KIND_REC]) begin
            rly_cmd_dp = rec_dp;
            rly_rec_ts = rly_gm ? item_rec[`ATW_R_TS_DOM] : item_rec[`ATW_R_TS_LOCAL];
            if (rec_match) begin
                rly_rec_in = 1'b1;
            end else if (rec_dom_ok) begin
                count_inc_next[rec_di*NUM_CNT+CNT_REC_MISMATCH] = 1'b1;
            end
        end

        // Sync or Follow_Up received
        if (take && item_kind[KIND_DESC] && desc_live) begin
            slv_cmd_dom = desc_di;
            rly_cmd_dom = desc_di;
            if (desc_type == `ATW_MSG_SYNC) begin
                count_inc_next[desc_di*NUM_CNT+CNT_RX_SYNC] = 1'b1;
                if (desc_from_slave && !desc_newer) begin
                    count_inc_next[desc_di*NUM_CNT+CNT_DISCARD_STALE] = 1'b1;
                end else if (desc_from_slave) begin
                    slv_accept        = 1'b1;
                    rly_context_clear = 1'b1;
                    rly_post          = 1'b1;
                    rly_post_mask     = master_mask[desc_di*NP+:NP] & {NP{cfg_relay[desc_di]}};
                end
            end else if (desc_type == `ATW_MSG_FOLLOW_UP) begin
                count_inc_next[desc_di*NUM_CNT+CNT_RX_FU] = 1'b1;
                if (desc_from_slave && fu_matches) begin
                    slv_fu_match = 1'b1;
                end else if (desc_from_slave) begin
                    count_inc_next[desc_di*NUM_CNT+CNT_FU_NO_MATCH] = 1'b1;
                end
            end
        end

        // Grandmaster Follow_Up from the domain egress time
        if (loaded_take && item_kind[KIND_FU] && (rly_state == DP_REC_IN)
            && !fu_busy[job_port_reg] && rly_gm) begin
            rly_cmd_dp = job_dp;
            rly_fu_sent = 1'b1;
            post_fu = 1'b1;
            post_port = job_port_reg;
            post_dom = job_dom_reg;
            post_corr = {48'd0, rly_ts[`ATW_TS_FRAC]};
            post_body = {
                {(BW - `ATW_WTS_W) {1'b0}}, rly_ts[`ATW_TS_SEC], 2'b00, rly_ts[`ATW_TS_NS]
            };
        end

        // Sync on a master port
        if (take && item_kind[KIND_SYNC] && sync_sel_valid && (rly_state == DP_SYNC_DUE)
            && !sync_busy[sync_sel_port]
            && (!sync_sel_one_step || rly_gm || rly_context_ready)) begin
            rly_cmd_dp        = sync_sel_dp;
            rly_sync_sent     = 1'b1;
            rly_sync_one_step = sync_sel_one_step;
            post_sync         = 1'b1;
            post_port         = sync_sel_port;
            post_dom          = sync_sel_dom;
            post_slot         = rly_slot + 4'd1;
            post_seq          = rly_seq + 16'd1;
            post_corr         = {IW{1'b0}};
            post_body         = {BW{1'b0}};
            post_one_step     = sync_sel_one_step;

            // A grandmaster takes the origin at departure, a relay lets the editor add its residence
            if (sync_sel_one_step && rly_gm) begin
                post_origin_now = 1'b1;
            end else if (sync_sel_one_step) begin
                post_corr = rly_corr;
                post_body = {rly_tlv, rly_rate, rly_origin};
                post_ref  = rly_ref;
                post_rate = rly_rate;
            end
        end

        // Timers of one domain
        if (take && item_kind[KIND_TIMER] && timer_any) begin
            slv_cmd_dom = timer_dom;
            rly_cmd_dom = timer_dom;
            if (timer_rx) begin
                slv_rx_timeout                                        = 1'b1;
                rly_context_clear                                     = 1'b1;
                count_inc_next[timer_dom*NUM_CNT+CNT_RECEIPT_TIMEOUT] = 1'b1;
                if (!sync_loss[timer_dom]) begin
                    irq_event_next[`ATW_IRQ_LOSS_SYNC] = 1'b1;
                end
            end else if (timer_pend) begin
                slv_pend_expire                                  = 1'b1;
                count_inc_next[timer_dom*NUM_CNT+CNT_FU_TIMEOUT] = 1'b1;
            end else begin
                slv_gm_tick   = 1'b1;
                rly_post      = 1'b1;
                rly_post_gm   = 1'b1;
                rly_post_mask = master_mask[timer_dom*NP+:NP];
            end
        end

        // Publish the pair and send its sample unless the step epoch is already stale. The
        // fresh flag covers every step since the accept, the compare a step in this cycle.
        // The sample also needs its domain live in the unregistered reset and epoch, which
        // run one cycle ahead of the rest of the engine.
        if ((state_reg == S_PUBLISH) && job_dom_live) begin
            rly_publish = 1'b1;
            smp_post = cfg_sample[job_dom_reg] && offset_fit && !smp_valid_reg && slv_step_fresh
                && (slv_pend_step == step_epoch_of(job_dom_reg)) && sample_dom_live;
        end

        // Relayed Follow_Up with the accumulated correction
        if ((state_reg == S_RL_POST) && job_dom_live && (rly_state == DP_REC_IN) && rly_context_ready
            && !fu_busy[job_port_reg]) begin
            rly_fu_sent = 1'b1;
            post_fu     = 1'b1;
        end
    end

    // Step through the pair and relay jobs
    always @(*) begin : seq_next
        state_next        = state_reg;
        after_mul_next    = after_mul_reg;
        job_dom_next      = job_dom_reg;
        job_port_next     = job_port_reg;
        job_epoch_next    = job_epoch_reg;
        job_one_step_next = job_one_step_reg;

        case (state_reg)
            S_IDLE: begin
                if (st_start) begin
                    job_dom_next      = st_dom;
                    job_port_next     = st_port;
                    job_epoch_next    = dom_epoch_of(st_dom);
                    job_one_step_next = sync_pick_one_step;
                    state_next        = S_LOAD;
                end
            end
            S_LOAD: begin
                if (pair_start) begin
                    job_epoch_next = item_desc[`ATW_DS_DOM_EPOCH];
                    state_next     = S_UP_MUL;
                end else if (relay_start) begin
                    state_next = S_RL_PARTS;
                end else if (take || !item_valid) begin
                    state_next = S_IDLE;
                end
            end
            S_MUL_WAIT: begin
                if (mul_done) begin
                    state_next = after_mul_reg;
                end
            end
            S_UP_MUL: begin
                after_mul_next = S_RATE_MUL;
            end
            S_RATE_MUL: begin
                after_mul_next = S_LINK_MUL;
            end
            S_LINK_MUL: begin
                after_mul_next = S_LINK_SUM;
            end
            S_LINK_SUM: state_next = S_TOTAL;
            S_TOTAL:    state_next = S_SAMPLE;

            // Wait for the two offset stages
            S_SAMPLE:   state_next = S_NORMAL;
            S_NORMAL:   state_next = S_PUBLISH;
            S_PUBLISH:  state_next = S_IDLE;
            S_RL_PARTS: state_next = S_RL_SPAN;
            S_RL_SPAN:  state_next = S_RL_RESID;
            S_RL_RESID: state_next = S_RL_MUL;
            S_RL_MUL: begin
                after_mul_next = S_RL_POST;
            end
            S_RL_POST:  state_next = S_IDLE;
            default:    state_next = S_IDLE;
        endcase

        // A multiply step waits for the request register, then for the product
        if ((calc_step_up || calc_step_rate || calc_step_link || calc_step_relay) && mul_free) begin
            state_next = S_MUL_WAIT;
        end
    end

    // Sample to the servo, withdrawn once its domain is stepped or reset
    always @(*) begin : sample_next
        smp_valid_next = smp_valid_reg && smp_fresh && !smp_ready;
        smp_data_next  = smp_data_reg;
        if (smp_post) begin
            smp_valid_next = 1'b1;
            smp_data_next = {
                job_epoch_reg, {(DOMW - DIW) {1'b0}}, job_dom_reg, slv_pend_step, offset
            };
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= S_IDLE;
            after_mul_reg    <= S_IDLE;
            job_dom_reg      <= {DIW{1'b0}};
            job_port_reg     <= {PW{1'b0}};
            job_epoch_reg    <= {EW{1'b0}};
            job_one_step_reg <= 1'b0;
            item_moved_reg   <= 1'b0;
            smp_valid_reg    <= 1'b0;
            count_inc_reg    <= {ND * NUM_CNT{1'b0}};
            irq_event_reg    <= {`ATW_IRQ_W{1'b0}};
        end else begin
            state_reg        <= state_next;
            after_mul_reg    <= after_mul_next;
            job_dom_reg      <= job_dom_next;
            job_port_reg     <= job_port_next;
            job_epoch_reg    <= job_epoch_next;
            job_one_step_reg <= job_one_step_next;
            item_moved_reg   <= item_moved_next;
            smp_valid_reg    <= smp_valid_next;
            count_inc_reg    <= count_inc_next;
            irq_event_reg    <= irq_event_next;
        end
    end

    // Sample data without reset, qualified by its valid bit
    always @(posedge clk) begin
        smp_data_reg <= smp_data_next;
    end

    assign calc_step_up = (state_reg == S_UP_MUL);
    assign calc_step_rate = (state_reg == S_RATE_MUL);
    assign calc_step_link = (state_reg == S_LINK_MUL);
    assign calc_step_sum = (state_reg == S_LINK_SUM);
    assign calc_step_total = (state_reg == S_TOTAL);
    assign calc_step_parts = (state_reg == S_RL_PARTS);
    assign calc_step_span = (state_reg == S_RL_SPAN);
    assign calc_step_resid = (state_reg == S_RL_RESID);
    assign calc_step_relay = (state_reg == S_RL_MUL);
    assign job_port = job_port_reg;
    assign job_dom = job_dom_reg;
    assign job_epoch = job_epoch_reg;

    // Gate the sample in the cycle its step or domain epoch goes stale, not one later. The
    // compare runs in every cycle the sample waits, so the first advance withdraws it.
    assign smp_fresh = (smp_data_reg[`ATW_S_STEP_EPOCH] == step_epoch_of(
        smp_di
    )) && (smp_data_reg[`ATW_S_DOM_EPOCH] == sample_epoch_of(
        smp_di
    )) && !sample_dom_rst[smp_di];
    assign smp_dom = smp_data_reg[`ATW_S_DOM];
    assign smp_di = smp_dom[DIW-1:0];
    assign smp_valid = smp_valid_reg;
    assign smp_data = smp_data_reg;
    assign item_ready = ((state_reg == S_IDLE) && (!item_valid || (!start_any && rec_room)))
        || ((state_reg == S_LOAD) && st_loaded);
    assign count_inc = count_inc_reg;
    assign irq_event = irq_event_reg;

endmodule
