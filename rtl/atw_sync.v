// Atwater-PTP sync engine

`include "atw_defs.vh"

module atw_sync #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [NUM_PORTS-1:0]                      port_rst,
    input  wire [NUM_PORTS*`ATW_EPOCH_W-1:0]         port_epoch,
    input  wire [NUM_DOMAINS-1:0]                    dom_rst,
    input  wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0]       dom_epoch,

    input  wire                                      reg_valid,
    input  wire                                      reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0]                reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0]                reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0]                reg_rdata,
    output wire                                      reg_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ATW_CLKID_W-1:0]                   cfg_clock_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_DOMAINS*8-1:0]                  cfg_dom_number,
    input  wire [NUM_DOMAINS*4-1:0]                  cfg_dom_major_sdo,
    input  wire [NUM_DOMAINS*8-1:0]                  cfg_dom_minor_sdo,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`ATW_TIME_W-1:0]                    local_time,
    input  wire [NUM_DOMAINS*`ATW_TIME_W-1:0]        dom_time,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0]       dom_step_epoch,

    input  wire [NUM_PORTS-1:0]                      desc_valid,
    input  wire [NUM_PORTS*`ATW_DESC_W-1:0]          desc_data,
    output wire [NUM_PORTS-1:0]                      desc_ready,
    input  wire [NUM_PORTS-1:0]                      rec_valid,
    input  wire [NUM_PORTS*`ATW_REC_W-1:0]           rec_data,
    output wire [NUM_PORTS-1:0]                      rec_ready,

    output wire [NUM_PORTS-1:0]                      sync_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0]         sync_data,
    input  wire [NUM_PORTS-1:0]                      sync_ready,
    output wire [NUM_PORTS-1:0]                      fu_valid,
    output wire [NUM_PORTS*`ATW_TXREQ_W-1:0]         fu_data,
    input  wire [NUM_PORTS-1:0]                      fu_ready,

    input  wire [NUM_PORTS*`ATW_IVL_W-1:0]           link_delay,
    input  wire [NUM_PORTS*`ATW_RATE_W-1:0]          nrr,
    input  wire [NUM_PORTS-1:0]                      as_capable,
    input  wire [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input  wire [NUM_DOMAINS-1:0]                    is_gm,

    output wire                                      mul_req_valid,
    input  wire                                      mul_req_ready,
    output wire [`ATW_MUL_A_W-1:0]                   mul_req_a,
    output wire [`ATW_MUL_B_W-1:0]                   mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0]               mul_req_tag,
    input  wire                                      mul_rsp_valid,
    input  wire [`ATW_MUL_P_W-1:0]                   mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0]               mul_rsp_tag,

    output wire                                      smp_valid,
    output wire [`ATW_SMP_W-1:0]                     smp_data,
    input  wire                                      smp_ready,
    output reg  [NUM_DOMAINS-1:0]                    sync_loss,
    output reg  [`ATW_IRQ_W-1:0]                     irq_event
);

    `include "atw_time_fn.vh"

    localparam NP    = NUM_PORTS;
    localparam ND    = NUM_DOMAINS;
    localparam NDP   = NUM_DOMAINS * NUM_PORTS;
    localparam PW    = `ATW_PORT_W;
    localparam DOMW  = `ATW_DOM_W;
    localparam EW    = `ATW_EPOCH_W;
    localparam DW    = `ATW_DESC_W;
    localparam RW    = `ATW_REC_W;
    localparam QW    = `ATW_TXREQ_W;
    localparam TW    = `ATW_TS_W;
    localparam WW    = `ATW_WTS_W;
    localparam IW    = `ATW_IVL_W;
    localparam RTW   = `ATW_RATE_W;
    localparam TLVW  = 144;
    localparam ARB_W = (NP > 1) ? $clog2(NP) : 1;
    localparam DPW   = (NDP > 1) ? $clog2(NDP) : 1;
    localparam DIW   = (ND > 1) ? $clog2(ND) : 1;
    localparam SHIFT = `ATW_RATE_SHIFT;

    // Sequencer states
    localparam [4:0] S_IDLE      = 5'd0;
    localparam [4:0] S_DESC      = 5'd1;
    localparam [4:0] S_MUL_WAIT  = 5'd2;
    localparam [4:0] S_UP_MUL    = 5'd3;
    localparam [4:0] S_RATE_MUL  = 5'd4;
    localparam [4:0] S_LINK_MUL  = 5'd5;
    localparam [4:0] S_SAMPLE    = 5'd6;
    localparam [4:0] S_NORMAL    = 5'd7;
    localparam [4:0] S_PUBLISH   = 5'd8;
    localparam [4:0] S_RL_PARTS  = 5'd9;
    localparam [4:0] S_RL_IVL    = 5'd10;
    localparam [4:0] S_RL_MUL    = 5'd11;
    localparam [4:0] S_RL_POST   = 5'd12;
    localparam [4:0] S_LINK_SUM  = 5'd13;
    localparam [4:0] S_TOTAL     = 5'd14;

    // Relay state per domain and port
    localparam [1:0] DP_IDLE     = 2'd0;
    localparam [1:0] DP_SYNC_DUE = 2'd1;
    localparam [1:0] DP_WAIT_REC = 2'd2;
    localparam [1:0] DP_REC_IN   = 2'd3;

    // Counters per domain
    localparam NUM_CNT             = 10;
    localparam CNT_RX_SYNC         = 0;
    localparam CNT_RX_FU           = 1;
    localparam CNT_DISCARD_STALE   = 2;
    localparam CNT_FU_NO_MATCH     = 3;
    localparam CNT_RECEIPT_TIMEOUT = 4;
    localparam CNT_TX_SYNC         = 5;
    localparam CNT_TX_FU           = 6;
    localparam CNT_REC_MISMATCH    = 7;
    localparam CNT_SAMPLES         = 8;
    localparam CNT_FU_TIMEOUT      = 9;


    reg  [31:0] now_reg;

    // Configuration per domain
    wire [ND-1:0]   cfg_relay_reg;
    wire [ND-1:0]   cfg_sample_reg;
    wire [ND*32-1:0] cfg_interval_flat;
    wire [ND*8-1:0] cfg_log_interval_flat;
    wire [ND*32-1:0] cfg_timeout_flat;
    wire [31:0]     cfg_interval_reg [0:ND-1];
    wire [7:0]      cfg_log_interval_reg [0:ND-1];
    wire [31:0]     cfg_timeout_reg  [0:ND-1];

    // Slave port state per domain
    reg  [ND-1:0]   last_valid;
    reg  [15:0]     last_seq     [0:ND-1];
    reg  [`ATW_PORTID_W-1:0] last_src [0:ND-1];
    reg  [ND-1:0]   pend_valid;
    reg  [15:0]     pend_seq     [0:ND-1];
    reg  [`ATW_PORTID_W-1:0] pend_src [0:ND-1];
    reg  [ARB_W-1:0] pend_port   [0:ND-1];
    reg  [TW-1:0]   pend_t_local [0:ND-1];
    reg  [TW-1:0]   pend_t_dom   [0:ND-1];
    reg  [EW-1:0]   pend_step    [0:ND-1];
    reg  [IW-1:0]   pend_corr    [0:ND-1];
    reg  [31:0]     pend_at      [0:ND-1];
    reg  [ND-1:0]   rx_armed;
    reg  [31:0]     rx_at        [0:ND-1];
    reg  [ND-1:0]   slave_seen;
    reg  [ARB_W-1:0] slave_prev  [0:ND-1];
    reg  [ND-1:0]   gm_prev;
    reg  [31:0]     gm_at        [0:ND-1];

    // Relay context per domain
    reg  [ND-1:0]   rl_ready;
    reg  [WW-1:0]   rl_origin    [0:ND-1];
    reg  [IW-1:0]   rl_corr      [0:ND-1];
    reg  [TLVW-1:0] rl_tlv       [0:ND-1];
    reg  [TW-1:0]   rl_t_local   [0:ND-1];
    reg  [IW-1:0]   rl_delay     [0:ND-1];
    reg  [RTW-1:0]  rate_ratio   [0:ND-1];

    // Relay state per domain and port, index d * NP + p
    reg  [1:0]      dp_state     [0:NDP-1];
    reg  [NDP-1:0]  dp_gm;
    reg  [15:0]     dp_seq       [0:NDP-1];
    reg  [3:0]      dp_slot      [0:NDP-1];
    reg  [TW-1:0]   dp_ts        [0:NDP-1];

    // TX request outputs per port
    reg  [NP-1:0]   sync_valid_reg;
    reg  [QW-1:0]   sync_data_reg [0:NP-1];
    reg  [NP-1:0]   fu_valid_reg;
    reg  [QW-1:0]   fu_data_reg   [0:NP-1];

    // Sample output
    reg                    smp_valid_reg;
    reg  [`ATW_SMP_W-1:0]  smp_data_reg;
    // The upper domain bits are constant when NUM_DOMAINS is below four
    /* verilator lint_off UNUSEDSIGNAL */
    wire [DOMW-1:0]        smp_dom;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [DIW-1:0]         smp_di;
    wire                   smp_fresh;

    // Counter events and status for the registers
    reg  [ND*NUM_CNT-1:0] count_inc;
    reg  [ND*4-1:0]      tx_sync_flat;
    reg  [ND*4-1:0]      tx_fu_flat;
    reg  [ND*RTW-1:0]    rate_flat;
    reg  [ND*32-1:0]     slave_flat;
    reg  [ND*32-1:0]     seq_flat;
    reg  [3:0]           tx_sync_count [0:ND-1];
    reg  [3:0]           tx_fu_count   [0:ND-1];

    // Sequencer
    reg  [4:0]       state_reg;
    reg  [4:0]       after_mul_reg;
    reg  [DOMW-1:0]  job_dom_reg;
    wire [DIW-1:0]   job_di;
    reg  [EW-1:0]    job_epoch_reg;
    reg  [ARB_W-1:0] job_port_reg;
    reg  [DPW-1:0]   job_dp_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [DW-1:0]    job_desc_reg;
    reg  [`ATW_BODY_W-1:0] body_reg;
    wire [DW-1:0]    desc_word;
    wire [15:0]      job_flags;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [RTW-1:0]   csro;
    reg  [IW-1:0]    fu_corr_reg;
    reg  signed [IW-1:0] delay_reg;
    reg  [RTW-1:0]   nrr_reg;
    reg  signed [IW-1:0] delay_nrr_reg;
    reg  [RTW-1:0]   rate_reg;
    reg  signed [IW-1:0] total_corr_reg;
    reg  signed [IW-1:0] corr_sum_reg;
    reg  signed [IW-1:0] link_sum_reg;
    reg  signed [IW-1:0] relay_base_reg;
    reg  signed [IW-1:0] resid_reg;
    reg  [`ATW_PARTS_W-1:0] parts_reg;
    wire [`ATW_TIME_W-1:0] offset_value;
    wire             offset_fit;

    // Multiplier
    reg                         mul_valid_reg;
    reg  [`ATW_MUL_A_W-1:0]     mul_a_reg;
    reg  [`ATW_MUL_B_W-1:0]     mul_b_reg;
    reg  [`ATW_ARITH_TAG_W-1:0] mul_tag_reg;
    reg  signed [IW-1:0]        product_reg;

    // Arbiters
    wire [NP-1:0]    rec_grant;
    wire [ARB_W-1:0] rec_grant_index;
    wire             rec_grant_valid;
    wire [NP-1:0]    desc_grant;
    wire [ARB_W-1:0] desc_grant_index;
    wire             desc_grant_valid;
    wire             rec_take;
    wire             desc_take;

    // Record decode
    /* verilator lint_off UNUSEDSIGNAL */
    wire [RW-1:0]            rec_word;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`ATW_HANDLE_W-1:0] rec_handle;
    wire [ARB_W-1:0]         rec_port;
    wire [DOMW-1:0]          rec_dom;
    wire [DIW-1:0]           rec_di;
    reg  [DPW-1:0]           rec_dp;
    wire                     rec_dom_ok;
    wire                     rec_match;

    // Descriptor fields of the current job
    wire [3:0]               job_type;
    wire [15:0]              job_seq;
    wire                     job_two_step;
    wire [IW-1:0]            job_corr;
    wire [`ATW_PORTID_W-1:0] job_src_id;
    wire                     job_dom_live;
    wire                     job_port_live;
    wire                     job_from_slave;
    wire                     job_newer;
    wire [15:0]              job_seq_step;

    // Role decode
    reg  [ND-1:0]    slave_valid;
    reg  [ARB_W-1:0] slave_port [0:ND-1];
    reg  [NP-1:0]    master_mask [0:ND-1];

    // Work pick
    reg              sync_pick_any;
    reg  [DPW-1:0]   sync_pick;
    reg  [DIW-1:0]   sync_pick_dom;
    reg  [ARB_W-1:0] sync_pick_port;
    reg              fu_pick_any;
    reg  [DPW-1:0]   fu_pick;
    reg  [DIW-1:0]   fu_pick_dom;
    reg  [ARB_W-1:0] fu_pick_port;
    reg              timer_any;
    reg  [DIW-1:0]   timer_dom;
    reg  [ND-1:0]    rx_due;
    reg  [ND-1:0]    gm_due;
    reg  [ND-1:0]    pend_due;


    function automatic [DPW-1:0] dp_index;
        input integer dom;
        input integer port;
        /* verilator lint_off UNUSEDSIGNAL */
        integer value;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            value = dom*NP + port;
            dp_index = value[DPW-1:0];
        end
    endfunction

    function automatic [EW-1:0] port_epoch_of;
        input [ARB_W-1:0] index;
        begin
            port_epoch_of = port_epoch[index*EW +: EW];
        end
    endfunction

    function automatic [EW-1:0] dom_epoch_of;
        input [DIW-1:0] index;
        begin
            dom_epoch_of = dom_epoch[index*EW +: EW];
        end
    endfunction

    function automatic [EW-1:0] step_epoch_of;
        input [DIW-1:0] index;
        begin
            step_epoch_of = dom_step_epoch[index*EW +: EW];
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

    // Product x 2^-41, sign extended to an interval
    function automatic signed [IW-1:0] scaled;
        /* verilator lint_off UNUSEDSIGNAL */
        input [`ATW_MUL_P_W-1:0] product;
        /* verilator lint_on UNUSEDSIGNAL */
        begin
            scaled = {{(IW + SHIFT - `ATW_MUL_P_W){product[`ATW_MUL_P_W-1]}},
                      product[`ATW_MUL_P_W-1:SHIFT]};
        end
    endfunction

    // Clamp a 64-bit rate sum to the 32-bit rate format
    function automatic [RTW-1:0] rate_clamp;
        input signed [IW-1:0] value;
        begin
            if (!value[IW-1] && (|value[IW-2:RTW-1])) begin
                rate_clamp = {1'b0, {(RTW - 1){1'b1}}};
            end else if (value[IW-1] && !(&value[IW-2:RTW-1])) begin
                rate_clamp = {1'b1, {(RTW - 1){1'b0}}};
            end else begin
                rate_clamp = value[RTW-1:0];
            end
        end
    endfunction

    function automatic [QW-1:0] tx_request;
        input [3:0]            msg_type;
        input [DIW-1:0]        dom;
        input [3:0]            slot;
        input [15:0]           seq;
        input [IW-1:0]         corr;
        input [EW-1:0]         epoch;
        input [`ATW_BODY_W-1:0] body;
        reg   [QW-1:0]         word;
        reg   [DOMW-1:0]       dom_wide;
        begin
            dom_wide = {DOMW{1'b0}};
            dom_wide[DIW-1:0] = dom;
            word = {QW{1'b0}};
            word[`ATW_Q_HANDLE]     = {slot, dom_wide, msg_type, `ATW_ENG_SYNC};
            word[`ATW_Q_TYPE]       = msg_type;
            word[`ATW_Q_DOM]        = dom_wide;
            word[`ATW_Q_DOMAIN_NUM] = cfg_dom_number[dom*8 +: 8];
            word[`ATW_Q_MAJOR_SDO]  = cfg_dom_major_sdo[dom*4 +: 4];
            word[`ATW_Q_MINOR_SDO]  = cfg_dom_minor_sdo[dom*8 +: 8];
            word[`ATW_Q_SEQ]        = seq;
            word[`ATW_Q_FLAGS]      = (msg_type == `ATW_MSG_SYNC) ? (16'd1 << `ATW_FLAG_TWO_STEP) : 16'd0;
            word[`ATW_Q_CORR]       = corr;
            word[`ATW_Q_LOG_INT]    = cfg_log_interval_reg[dom];
            word[`ATW_Q_PORT_EPOCH] = epoch;
            word[`ATW_Q_STEP_EPOCH] = step_epoch_of(dom);
            word[`ATW_Q_DOM_EPOCH]  = dom_epoch_of(dom);
            word[`ATW_Q_BODY]       = body;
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

    // Records go first and descriptors last, so a descriptor flood cannot starve relay work or timers
    assign rec_take   = (state_reg == S_IDLE) && rec_grant_valid;
    assign desc_take  = (state_reg == S_IDLE) && !rec_grant_valid && !fu_pick_any && !sync_pick_any
                     && !timer_any && desc_grant_valid;
    assign rec_ready  = rec_take ? rec_grant : {NP{1'b0}};
    assign desc_ready = desc_take ? desc_grant : {NP{1'b0}};

    // Decode roles
    always @(*) begin : role_decode
        integer d;
        integer p;

        for (d = 0; d < ND; d = d + 1) begin
            slave_valid[d] = 1'b0;
            slave_port[d]  = {ARB_W{1'b0}};
            master_mask[d] = {NP{1'b0}};
            for (p = NP - 1; p >= 0; p = p - 1) begin
                if (role[(d*NP + p)*`ATW_ROLE_W +: `ATW_ROLE_W] == `ATW_ROLE_SLAVE) begin
                    slave_valid[d] = 1'b1;
                    slave_port[d]  = p[ARB_W-1:0];
                end
                master_mask[d][p] = (role[(d*NP + p)*`ATW_ROLE_W +: `ATW_ROLE_W] == `ATW_ROLE_MASTER)
                                 && as_capable[p] && !port_rst[p];
            end
        end
    end

    // Decode the granted record
    assign rec_word   = rec_data[rec_grant_index*RW +: RW];
    assign rec_handle = rec_word[`ATW_R_HANDLE];
    assign rec_port   = rec_grant_index;
    assign rec_dom    = rec_handle[`ATW_H_DOM];
    assign rec_di     = rec_dom[DIW-1:0];
    assign rec_dom_ok = ({30'd0, rec_dom} < ND);

    always @(*) begin : record_slot
        integer d;
        integer p;

        rec_dp = {DPW{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                if ((rec_dom == d[DOMW-1:0]) && (rec_port == p[ARB_W-1:0])) begin
                    rec_dp = dp_index(d, p);
                end
            end
        end
    end

    assign rec_match = rec_dom_ok
                    && (rec_handle[`ATW_H_ENG] == `ATW_ENG_SYNC)
                    && (rec_handle[`ATW_H_TYPE] == `ATW_MSG_SYNC)
                    && (dp_state[rec_dp] == DP_WAIT_REC)
                    && (rec_handle[`ATW_H_SLOT] == dp_slot[rec_dp])
                    && (rec_word[`ATW_R_SEQ] == dp_seq[rec_dp])
                    && (rec_word[`ATW_R_PORT_EPOCH] == port_epoch_of(rec_port))
                    && (rec_word[`ATW_R_DOM_EPOCH] == dom_epoch_of(rec_di))
                    && !port_rst[rec_port] && !dom_rst[rec_di];

    // Decode the current descriptor
    assign job_di         = job_dom_reg[DIW-1:0];
    assign job_type       = job_desc_reg[`ATW_D_TYPE];
    assign job_seq        = job_desc_reg[`ATW_D_SEQ];
    assign desc_word      = desc_data[desc_grant_index*DW +: DW];
    assign job_flags      = job_desc_reg[`ATW_D_FLAGS];
    assign job_two_step   = job_flags[`ATW_FLAG_TWO_STEP];
    assign csro           = body_reg[`ATW_B_CSRO];
    assign job_corr       = job_desc_reg[`ATW_D_CORR];
    assign job_src_id     = job_desc_reg[`ATW_D_SRC_ID];
    assign job_dom_live   = (job_epoch_reg == dom_epoch_of(job_di)) && !dom_rst[job_di];
    assign job_port_live  = (job_desc_reg[`ATW_D_PORT_EPOCH] == port_epoch_of(job_port_reg))
                         && !port_rst[job_port_reg];
    assign job_from_slave = slave_valid[job_di] && (slave_port[job_di] == job_port_reg)
                         && !is_gm[job_di];
    assign job_seq_step   = job_seq - last_seq[job_di];
    assign job_newer      = !last_valid[job_di] || (job_src_id != last_src[job_di])
                         || ((job_seq_step != 16'd0) && !job_seq_step[15]);

    // Pick relay work and timers
    always @(*) begin : work_pick
        integer d;
        integer p;

        sync_pick_any  = 1'b0;
        sync_pick      = {DPW{1'b0}};
        sync_pick_dom  = {DIW{1'b0}};
        sync_pick_port = {ARB_W{1'b0}};
        fu_pick_any    = 1'b0;
        fu_pick        = {DPW{1'b0}};
        fu_pick_dom    = {DIW{1'b0}};
        fu_pick_port   = {ARB_W{1'b0}};
        for (d = ND - 1; d >= 0; d = d - 1) begin
            for (p = NP - 1; p >= 0; p = p - 1) begin
                if ((dp_state[d*NP + p] == DP_SYNC_DUE) && !sync_valid_reg[p]) begin
                    sync_pick_any  = 1'b1;
                    sync_pick      = dp_index(d, p);
                    sync_pick_dom  = d[DIW-1:0];
                    sync_pick_port = p[ARB_W-1:0];
                end
                if ((dp_state[d*NP + p] == DP_REC_IN) && !fu_valid_reg[p]
                    && (dp_gm[d*NP + p] || rl_ready[d])) begin
                    fu_pick_any  = 1'b1;
                    fu_pick      = dp_index(d, p);
                    fu_pick_dom  = d[DIW-1:0];
                    fu_pick_port = p[ARB_W-1:0];
                end
            end
        end

        timer_any = 1'b0;
        timer_dom = {DIW{1'b0}};
        for (d = ND - 1; d >= 0; d = d - 1) begin
            rx_due[d] = rx_armed[d] && due(now_reg, rx_at[d]);
            gm_due[d] = is_gm[d] && gm_prev[d] && due(now_reg, gm_at[d]);
            pend_due[d] = pend_valid[d] && due(now_reg, pend_at[d]);
            if (rx_due[d] || gm_due[d] || pend_due[d]) begin
                timer_any = 1'b1;
                timer_dom = d[DIW-1:0];
            end
        end
    end

    // Offset sample arithmetic, two stages
    atw_sync_offset u_offset (
        .clk       (clk),
        .ingress   (pend_t_dom[job_di]),
        .origin    (body_reg[`ATW_B_ORIGIN]),
        .correction(total_corr_reg),
        .offset    (offset_value),
        .fit       (offset_fit)
    );

    // Main sequencer
    always @(posedge clk) begin : sequencer
        integer d;
        integer p;
        integer k;

        count_inc <= {ND*NUM_CNT{1'b0}};
        irq_event <= {`ATW_IRQ_W{1'b0}};
        now_reg   <= now_reg + 32'd1;

        // Drop outputs once taken
        for (p = 0; p < NP; p = p + 1) begin
            if (sync_valid_reg[p] && sync_ready[p]) begin
                sync_valid_reg[p] <= 1'b0;
            end
            if (fu_valid_reg[p] && fu_ready[p]) begin
                fu_valid_reg[p] <= 1'b0;
            end
        end

        if (mul_valid_reg && mul_req_ready) begin
            mul_valid_reg <= 1'b0;
        end

        // Withdraw a sample whose domain was stepped or reset
        if (smp_valid_reg && !smp_fresh) begin
            smp_valid_reg <= 1'b0;
        end else if (smp_valid_reg && smp_ready) begin
            smp_valid_reg <= 1'b0;
            count_inc[smp_di*NUM_CNT + CNT_SAMPLES] <= 1'b1;
        end

        // Follow the slave port and grandmaster role
        for (d = 0; d < ND; d = d + 1) begin
            gm_prev[d] <= is_gm[d];
            if (is_gm[d] && !gm_prev[d]) begin
                gm_at[d] <= now_reg;
            end
            slave_seen[d] <= slave_valid[d] && !is_gm[d];
            slave_prev[d] <= slave_port[d];
            if (!slave_valid[d] || is_gm[d]) begin
                rx_armed[d]  <= 1'b0;
                sync_loss[d] <= 1'b0;
            end else if (!slave_seen[d] || (slave_prev[d] != slave_port[d])) begin
                rx_armed[d] <= 1'b1;
                rx_at[d]    <= now_reg + cfg_timeout_reg[d];
            end
        end

        case (state_reg)
            S_IDLE: begin
                if (rec_take) begin
                    // Two-step record of a Sync
                    if (rec_match) begin
                        dp_state[rec_dp] <= DP_REC_IN;
                        dp_ts[rec_dp]    <= dp_gm[rec_dp] ? rec_word[`ATW_R_TS_DOM]
                                                          : rec_word[`ATW_R_TS_LOCAL];
                    end else if (rec_dom_ok) begin
                        count_inc[rec_di*NUM_CNT + CNT_REC_MISMATCH] <= 1'b1;
                    end
                end else if (desc_take) begin
                    job_desc_reg  <= desc_word;
                    job_port_reg  <= desc_grant_index;
                    job_dom_reg   <= desc_word[`ATW_D_DOM];
                    job_epoch_reg <= desc_word[`ATW_D_DOM_EPOCH];
                    state_reg     <= S_DESC;
                end else if (fu_pick_any) begin
                    job_dp_reg    <= fu_pick;
                    job_dom_reg   <= {DOMW{1'b0}};
                    job_dom_reg[DIW-1:0] <= fu_pick_dom;
                    job_port_reg  <= fu_pick_port;
                    job_epoch_reg <= dom_epoch_of(fu_pick_dom);
                    if (dp_gm[fu_pick]) begin
                        // Grandmaster Follow_Up from the domain egress time
                        dp_state[fu_pick] <= DP_IDLE;
                        fu_valid_reg[fu_pick_port] <= 1'b1;
                        fu_data_reg[fu_pick_port]  <= tx_request(
                            `ATW_MSG_FOLLOW_UP, fu_pick_dom, dp_slot[fu_pick], dp_seq[fu_pick],
                            {48'd0, dp_ts[fu_pick][`ATW_TS_FRAC]}, port_epoch_of(fu_pick_port),
                            {{(`ATW_BODY_W - WW){1'b0}},
                             dp_ts[fu_pick][`ATW_TS_SEC], 2'b00, dp_ts[fu_pick][`ATW_TS_NS]});
                    end else begin
                        state_reg <= S_RL_PARTS;
                    end
                end else if (sync_pick_any) begin
                    // Two-step Sync on a master port
                    dp_state[sync_pick] <= DP_WAIT_REC;
                    dp_seq[sync_pick]   <= dp_seq[sync_pick] + 16'd1;
                    dp_slot[sync_pick]  <= dp_slot[sync_pick] + 4'd1;
                    sync_valid_reg[sync_pick_port] <= 1'b1;
                    sync_data_reg[sync_pick_port]  <= tx_request(
                        `ATW_MSG_SYNC, sync_pick_dom, dp_slot[sync_pick] + 4'd1,
                        dp_seq[sync_pick] + 16'd1, {IW{1'b0}}, port_epoch_of(sync_pick_port),
                        {`ATW_BODY_W{1'b0}});
                end else if (timer_any) begin
                    if (rx_due[timer_dom]) begin
                        // Sync receipt timeout
                        rx_armed[timer_dom]   <= 1'b0;
                        last_valid[timer_dom] <= 1'b0;
                        pend_valid[timer_dom] <= 1'b0;
                        rl_ready[timer_dom]   <= 1'b0;
                        if (!sync_loss[timer_dom]) begin
                            irq_event[`ATW_IRQ_LOSS_SYNC] <= 1'b1;
                        end
                        sync_loss[timer_dom]  <= 1'b1;
                        count_inc[timer_dom*NUM_CNT + CNT_RECEIPT_TIMEOUT] <= 1'b1;
                    end else if (pend_due[timer_dom]) begin
                        // Expire a Sync whose Follow_Up did not come within one interval
                        pend_valid[timer_dom] <= 1'b0;
                        count_inc[timer_dom*NUM_CNT + CNT_FU_TIMEOUT] <= 1'b1;
                    end else begin
                        // Originate Sync as grandmaster
                        gm_at[timer_dom] <= gm_at[timer_dom] + cfg_interval_reg[timer_dom];
                        if (due(now_reg, gm_at[timer_dom] + cfg_interval_reg[timer_dom])) begin
                            gm_at[timer_dom] <= now_reg + cfg_interval_reg[timer_dom];
                        end
                        for (p = 0; p < NP; p = p + 1) begin
                            if (master_mask[timer_dom][p]) begin
                                dp_state[timer_dom*NP + p] <= DP_SYNC_DUE;
                                dp_gm[timer_dom*NP + p]    <= 1'b1;
                            end
                        end
                    end
                end
            end

            S_DESC: begin
                state_reg <= S_IDLE;
                if (job_dom_live && job_port_live && ({30'd0, job_dom_reg} < ND)) begin
                    if (job_type == `ATW_MSG_SYNC) begin
                        count_inc[job_di*NUM_CNT + CNT_RX_SYNC] <= 1'b1;
                        if (job_from_slave && !job_newer) begin
                            count_inc[job_di*NUM_CNT + CNT_DISCARD_STALE] <= 1'b1;
                        end else if (job_from_slave) begin
                            // Accept, replacing any pending Sync
                            last_valid[job_di]    <= 1'b1;
                            last_seq[job_di]      <= job_seq;
                            last_src[job_di]      <= job_src_id;
                            pend_valid[job_di]    <= job_two_step;
                            pend_seq[job_di]      <= job_seq;
                            pend_src[job_di]      <= job_src_id;
                            pend_port[job_di]     <= job_port_reg;
                            pend_t_local[job_di]  <= job_desc_reg[`ATW_D_TS_LOCAL];
                            pend_t_dom[job_di]    <= job_desc_reg[`ATW_D_TS_DOM];
                            pend_step[job_di]     <= job_desc_reg[`ATW_D_STEP_EPOCH];
                            pend_corr[job_di]     <= job_corr;
                            pend_at[job_di]       <= now_reg + cfg_interval_reg[job_di];
                            rx_armed[job_di]      <= 1'b1;
                            rx_at[job_di]         <= now_reg + cfg_timeout_reg[job_di];
                            sync_loss[job_di]     <= 1'b0;
                            rl_ready[job_di]      <= 1'b0;
                            for (p = 0; p < NP; p = p + 1) begin
                                if (master_mask[job_di][p] && cfg_relay_reg[job_di]) begin
                                    dp_state[job_di*NP + p] <= DP_SYNC_DUE;
                                    dp_gm[job_di*NP + p]    <= 1'b0;
                                end else if (!dp_gm[job_di*NP + p]) begin
                                    dp_state[job_di*NP + p] <= DP_IDLE;
                                end
                            end

                            // One-step Sync carries its own origin
                            if (!job_two_step) begin
                                body_reg    <= job_desc_reg[`ATW_D_BODY];
                                fu_corr_reg <= {IW{1'b0}};
                                state_reg   <= S_UP_MUL;
                            end
                        end
                    end else if (job_type == `ATW_MSG_FOLLOW_UP) begin
                        count_inc[job_di*NUM_CNT + CNT_RX_FU] <= 1'b1;
                        if (job_from_slave && pend_valid[job_di]
                            && (job_seq == pend_seq[job_di])
                            && (job_src_id == pend_src[job_di])
                            && (job_port_reg == pend_port[job_di])) begin
                            pend_valid[job_di] <= 1'b0;
                            body_reg    <= job_desc_reg[`ATW_D_BODY];
                            fu_corr_reg <= job_corr;
                            state_reg   <= S_UP_MUL;
                        end else if (job_from_slave) begin
                            count_inc[job_di*NUM_CNT + CNT_FU_NO_MATCH] <= 1'b1;
                        end
                    end
                end
            end

            S_UP_MUL: begin
                // meanLinkDelay x neighborRateRatio epsilon
                delay_reg <= link_delay[pend_port[job_di]*IW +: IW];
                nrr_reg   <= nrr[pend_port[job_di]*RTW +: RTW];
                if (!mul_valid_reg) begin
                    mul_valid_reg <= 1'b1;
                    mul_a_reg     <= link_delay[pend_port[job_di]*IW +: `ATW_MUL_A_W];
                    mul_b_reg     <= nrr[pend_port[job_di]*RTW +: RTW];
                    mul_tag_reg   <= {2'b01, job_epoch_reg, job_dom_reg};
                    after_mul_reg <= S_RATE_MUL;
                    state_reg     <= S_MUL_WAIT;
                end
            end

            S_MUL_WAIT: begin
                if (mul_rsp_valid && (mul_rsp_tag == mul_tag_reg)) begin
                    product_reg <= scaled(mul_rsp_product);
                    state_reg   <= after_mul_reg;
                end
            end

            S_RATE_MUL: begin
                // meanLinkDelay / neighborRateRatio to first order
                delay_nrr_reg <= delay_reg - product_reg;
                if (!mul_valid_reg) begin
                    mul_valid_reg <= 1'b1;
                    mul_a_reg     <= {{(`ATW_MUL_A_W - RTW){csro[RTW-1]}}, csro};
                    mul_b_reg     <= nrr_reg;
                    after_mul_reg <= S_LINK_MUL;
                    state_reg     <= S_MUL_WAIT;
                end
            end

            S_LINK_MUL: begin
                // rateRatio = (1 + c)(1 + n) - 1 = c + n + c x n
                rate_reg <= rate_clamp($signed({{(IW - RTW){csro[RTW-1]}}, csro})
                                     + $signed({{(IW - RTW){nrr_reg[RTW-1]}}, nrr_reg})
                                     + product_reg);
                if (!mul_valid_reg) begin
                    mul_valid_reg <= 1'b1;
                    mul_a_reg     <= delay_reg[`ATW_MUL_A_W-1:0];
                    mul_b_reg     <= csro;
                    after_mul_reg <= S_LINK_SUM;
                    state_reg     <= S_MUL_WAIT;
                end
            end

            S_LINK_SUM: begin
                // Link delay in grandmaster time is meanLinkDelay x (1 + c)
                corr_sum_reg   <= pend_corr[job_di] + fu_corr_reg;
                link_sum_reg   <= delay_reg + product_reg;
                state_reg      <= S_TOTAL;
            end

            S_TOTAL: begin
                total_corr_reg <= corr_sum_reg + link_sum_reg;
                state_reg      <= S_SAMPLE;
            end

            // Wait for the two offset stages
            S_SAMPLE: begin
                state_reg <= S_NORMAL;
            end

            S_NORMAL: begin
                state_reg <= S_PUBLISH;
            end

            S_PUBLISH: begin
                state_reg <= S_IDLE;
                if (job_dom_live) begin
                    rate_ratio[job_di] <= rate_reg;
                    rl_ready[job_di]   <= 1'b1;
                    rl_origin[job_di]  <= body_reg[`ATW_B_ORIGIN];
                    rl_corr[job_di]    <= pend_corr[job_di] + fu_corr_reg;
                    rl_tlv[job_di]     <= body_reg[`ATW_BODY_W-1:`ATW_BODY_W-TLVW];
                    rl_t_local[job_di] <= pend_t_local[job_di];
                    rl_delay[job_di]   <= delay_nrr_reg;

                    // Send the sample unless its step epoch is already stale
                    if (cfg_sample_reg[job_di] && offset_fit && !smp_valid_reg
                        && (pend_step[job_di] == step_epoch_of(job_di))) begin
                        smp_valid_reg <= 1'b1;
                        smp_data_reg  <= {job_epoch_reg, job_dom_reg, pend_step[job_di],
                                          offset_value};
                    end
                end
            end

            S_RL_PARTS: begin
                // Residence from upstreamTxTime to egress, in LocalClock
                parts_reg <= time_parts(dp_ts[job_dp_reg][`ATW_TS_SEC],
                                        {2'b00, dp_ts[job_dp_reg][`ATW_TS_NS]},
                                        dp_ts[job_dp_reg][`ATW_TS_FRAC],
                                        rl_t_local[job_di][`ATW_TS_SEC],
                                        {2'b00, rl_t_local[job_di][`ATW_TS_NS]},
                                        rl_t_local[job_di][`ATW_TS_FRAC]);
                state_reg <= S_RL_IVL;
            end

            S_RL_IVL: begin
                resid_reg <= parts_interval(parts_reg) + rl_delay[job_di];
                state_reg <= S_RL_MUL;
            end

            S_RL_MUL: begin
                relay_base_reg <= rl_corr[job_di] + resid_reg;
                if (!mul_valid_reg) begin
                    mul_valid_reg <= 1'b1;
                    mul_a_reg     <= resid_reg[`ATW_MUL_A_W-1:0];
                    mul_b_reg     <= rate_ratio[job_di];
                    mul_tag_reg   <= {2'b10, job_epoch_reg, job_dom_reg};
                    after_mul_reg <= S_RL_POST;
                    state_reg     <= S_MUL_WAIT;
                end
            end

            S_RL_POST: begin
                // Relayed Follow_Up with the accumulated correction
                state_reg <= S_IDLE;
                if (job_dom_live && (dp_state[job_dp_reg] == DP_REC_IN) && rl_ready[job_di]) begin
                    dp_state[job_dp_reg] <= DP_IDLE;
                    fu_valid_reg[job_port_reg] <= 1'b1;
                    fu_data_reg[job_port_reg]  <= tx_request(
                        `ATW_MSG_FOLLOW_UP, job_di, dp_slot[job_dp_reg], dp_seq[job_dp_reg],
                        relay_base_reg + product_reg,
                        port_epoch_of(job_port_reg),
                        {rl_tlv[job_di], rate_ratio[job_di], rl_origin[job_di]});
                end
            end

            default: begin
                state_reg <= S_IDLE;
            end
        endcase

        // Clear ports held in reset
        for (p = 0; p < NP; p = p + 1) begin
            if (port_rst[p]) begin
                sync_valid_reg[p] <= 1'b0;
                fu_valid_reg[p]   <= 1'b0;
                for (d = 0; d < ND; d = d + 1) begin
                    dp_state[d*NP + p] <= DP_IDLE;
                    if (pend_port[d] == p[ARB_W-1:0]) begin
                        pend_valid[d] <= 1'b0;
                        last_valid[d] <= 1'b0;
                    end
                end
            end
        end

        // Clear domains held in reset
        for (d = 0; d < ND; d = d + 1) begin
            if (dom_rst[d]) begin
                last_valid[d] <= 1'b0;
                pend_valid[d] <= 1'b0;
                rl_ready[d]   <= 1'b0;
                rx_armed[d]   <= 1'b0;
                sync_loss[d]  <= 1'b0;
                slave_seen[d] <= 1'b0;
                gm_prev[d]    <= 1'b0;
                rate_ratio[d] <= {RTW{1'b0}};
                for (p = 0; p < NP; p = p + 1) begin
                    dp_state[d*NP + p] <= DP_IDLE;
                end
            end
        end

        // Core reset
        if (!rst_n) begin
            state_reg      <= S_IDLE;
            now_reg        <= 32'd0;
            mul_valid_reg  <= 1'b0;
            smp_valid_reg  <= 1'b0;
            sync_valid_reg <= {NP{1'b0}};
            fu_valid_reg   <= {NP{1'b0}};
            sync_loss      <= {ND{1'b0}};
            irq_event      <= {`ATW_IRQ_W{1'b0}};
            count_inc      <= {ND*NUM_CNT{1'b0}};
            last_valid     <= {ND{1'b0}};
            pend_valid     <= {ND{1'b0}};
            rl_ready       <= {ND{1'b0}};
            rx_armed       <= {ND{1'b0}};
            slave_seen     <= {ND{1'b0}};
            gm_prev        <= {ND{1'b0}};
            dp_gm          <= {NDP{1'b0}};
            for (d = 0; d < ND; d = d + 1) begin
                rate_ratio[d] <= {RTW{1'b0}};
                pend_port[d]  <= {ARB_W{1'b0}};
                gm_at[d]      <= 32'd0;
                rx_at[d]      <= 32'd0;
            end
            for (k = 0; k < NDP; k = k + 1) begin
                dp_state[k] <= DP_IDLE;
                dp_seq[k]   <= 16'd0;
                dp_slot[k]  <= 4'd0;
            end
        end
    end

    // Count transmitted Sync and Follow_Up per domain
    always @(*) begin : transmit_count
        integer d;
        integer p;

        for (d = 0; d < ND; d = d + 1) begin
            tx_sync_count[d] = 4'd0;
            tx_fu_count[d]   = 4'd0;
            for (p = 0; p < NP; p = p + 1) begin
                if (sync_valid_reg[p] && sync_ready[p] && (sync_data_reg[p][`ATW_Q_DOM] == d[DOMW-1:0])) begin
                    tx_sync_count[d] = tx_sync_count[d] + 4'd1;
                end
                if (fu_valid_reg[p] && fu_ready[p] && (fu_data_reg[p][`ATW_Q_DOM] == d[DOMW-1:0])) begin
                    tx_fu_count[d] = tx_fu_count[d] + 4'd1;
                end
            end
        end
    end

    // Registers and counters
    always @(*) begin : register_status
        integer d;

        for (d = 0; d < ND; d = d + 1) begin
            tx_sync_flat[d*4 +: 4] = tx_sync_count[d];
            tx_fu_flat[d*4 +: 4]   = tx_fu_count[d];
            rate_flat[d*RTW +: RTW] = rate_ratio[d];
            slave_flat[d*32 +: 32]  = {21'd0, is_gm[d], sync_loss[d], slave_valid[d], 5'd0,
                                       {{(PW - ARB_W){1'b0}}, slave_port[d]}};
            seq_flat[d*32 +: 32]    = {15'd0, last_valid[d], last_seq[d]};
        end
    end

    atw_sync_regs #(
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
        .tx_sync_count   (tx_sync_flat),
        .tx_fu_count     (tx_fu_flat),
        .rate_ratio      (rate_flat),
        .slave_status    (slave_flat),
        .last_seq_status (seq_flat),
        .cfg_relay       (cfg_relay_reg),
        .cfg_sample      (cfg_sample_reg),
        .cfg_interval    (cfg_interval_flat),
        .cfg_log_interval(cfg_log_interval_flat),
        .cfg_timeout     (cfg_timeout_flat)
    );

    // Drive the outputs
    genvar g;
    generate
        for (g = 0; g < ND; g = g + 1) begin : g_cfg
            assign cfg_interval_reg[g]     = cfg_interval_flat[g*32 +: 32];
            assign cfg_log_interval_reg[g] = cfg_log_interval_flat[g*8 +: 8];
            assign cfg_timeout_reg[g]      = cfg_timeout_flat[g*32 +: 32];
        end

        for (g = 0; g < NP; g = g + 1) begin : g_out
            assign sync_data[g*QW +: QW] = sync_data_reg[g];
            assign fu_data[g*QW +: QW]   = fu_data_reg[g];
        end
    endgenerate

    assign sync_valid    = sync_valid_reg;
    assign fu_valid      = fu_valid_reg;
    // Gate the sample in the cycle its step epoch goes stale, not one later
    assign smp_fresh     = (smp_data_reg[`ATW_S_STEP_EPOCH] == step_epoch_of(smp_di))
                        && (smp_data_reg[`ATW_S_DOM_EPOCH] == dom_epoch_of(smp_di))
                        && !dom_rst[smp_di];
    assign smp_valid     = smp_valid_reg && smp_fresh;
    assign smp_data      = smp_data_reg;
    assign smp_dom       = smp_data_reg[`ATW_S_DOM];
    assign smp_di        = smp_dom[DIW-1:0];
    assign mul_req_valid = mul_valid_reg;
    assign mul_req_a     = mul_a_reg;
    assign mul_req_b     = mul_b_reg;
    assign mul_req_tag   = mul_tag_reg;

endmodule
