// BMCA engine

`include "atw_defs.vh"

module atw_bmca #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [NUM_PORTS-1:0]                 port_rst,
    input  wire [NUM_PORTS*`ATW_EPOCH_W-1:0]    port_epoch,
    input  wire [NUM_DOMAINS-1:0]               dom_rst,
    input  wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0]  dom_epoch,

    // Register bus
    input  wire                                 reg_valid,
    input  wire                                 reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0]           reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0]           reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0]           reg_rdata,
    output wire                                 reg_hit,

    // Global configuration
    input  wire [`ATW_CLKID_W-1:0]              cfg_clock_id,
    input  wire [NUM_DOMAINS*8-1:0]             cfg_dom_number,
    input  wire [NUM_DOMAINS*4-1:0]             cfg_dom_major_sdo,
    input  wire [NUM_DOMAINS*8-1:0]             cfg_dom_minor_sdo,

    // Announce and Signaling descriptors per port
    input  wire [NUM_PORTS-1:0]                 desc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [NUM_PORTS*`ATW_DESC_W-1:0]     desc_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [NUM_PORTS-1:0]                 desc_ready,

    // TX requests per port
    output reg  [NUM_PORTS-1:0]                 ann_valid,
    output reg  [NUM_PORTS*`ATW_TXREQ_W-1:0]    ann_data,
    input  wire [NUM_PORTS-1:0]                 ann_ready,
    output reg  [NUM_PORTS-1:0]                 sig_valid,
    output reg  [NUM_PORTS*`ATW_TXREQ_W-1:0]    sig_data,
    input  wire [NUM_PORTS-1:0]                 sig_ready,

    // PathTrace commit and release
    output reg                                  tr_valid,
    output reg  [`ATW_PORT_W-1:0]               tr_port,
    output reg  [2:0]                           tr_slot,
    output reg  [`ATW_DOM_W-1:0]                tr_dom,
    output reg                                  tr_commit,

    // Protocol state
    input  wire [NUM_PORTS-1:0]                 as_capable,
    input  wire [NUM_DOMAINS-1:0]               sync_loss,
    input  wire [NUM_DOMAINS-1:0]               servo_unusable,
    output reg  [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    output reg  [NUM_DOMAINS-1:0]               is_gm,
    output reg  [`ATW_IRQ_W-1:0]                irq_event
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NE = ND * NP;
    localparam PW = `ATW_PORT_W;
    localparam DMW = `ATW_DOM_W;
    localparam EW = `ATW_EPOCH_W;
    localparam DW = `ATW_DESC_W;
    localparam QW = `ATW_TXREQ_W;
    localparam RW = `ATW_ROLE_W;
    localparam BW = `ATW_BODY_W;
    localparam TRACE_BODY_W = 168;
    localparam ARB_W = (NP > 1) ? $clog2(NP) : 1;
    localparam [2:0] ND_LIMIT = ND[2:0];
    localparam integer LAST_PORT_INDEX = NP - 1;
    localparam integer LAST_DOM_INDEX = ND - 1;
    localparam [PW-1:0] LAST_PORT = LAST_PORT_INDEX[PW-1:0];
    localparam [DMW-1:0] LAST_DOM = LAST_DOM_INDEX[DMW-1:0];
    localparam [7:0] NP_BYTE = NP[7:0];

    // Counter indices
    localparam C_RX_ANNOUNCE   = 0;
    localparam C_DISCARD_STEPS = 1;
    localparam C_DISCARD_OWN   = 2;
    localparam C_DISCARD_LOOP  = 3;
    localparam C_ANN_TIMEOUT   = 4;
    localparam C_TX_ANNOUNCE   = 5;
    localparam C_RX_SIGNALING  = 6;
    localparam C_TX_SIGNALING  = 7;

    // The gPTP-capable TLV goes to every port, so the target is all ones
    localparam [`ATW_PORTID_W-1:0] TARGET_ALL = {`ATW_PORTID_W{1'b1}};
    localparam [7:0] LOG_INT_SIGNALING = 8'h7F;
    localparam [23:0] SUBTYPE_GPTP_CAP = `ATW_ORG_SUB_GPTP_CAP;

    integer d;
    integer p;
    integer e;

    // Configuration from the register block
    wire [ND-1:0]        cfg_gm;
    wire [ND-1:0]        cfg_sig_enable;
    wire [ND-1:0]        cfg_auto;
    wire [ND*8-1:0]      cfg_priority1;
    wire [ND*8-1:0]      cfg_priority2;
    wire [ND*32-1:0]     cfg_quality;
    wire [ND*NP*2-1:0]   cfg_port_role;
    wire [ND*32-1:0]     cfg_ann_interval;
    wire [ND*8-1:0]      cfg_ann_log_interval;
    wire [ND*32-1:0]     cfg_ann_timeout;
    wire [ND*16-1:0]     cfg_steps_limit;
    wire [ND*32-1:0]     cfg_time_source;
    wire [ND*32-1:0]     cfg_sig_interval;
    wire [ND*8-1:0]      cfg_sig_log_interval;
    reg  [ND*32-1:0]     gm_info;
    reg  [ND*32-1:0]     gm_time_info;
    reg  [ND*8-1:0]      count_inc;

    // Data-set comparison
    reg  [ND*112-1:0]    own_system;
    reg  [NE-1:0]        port_enable;
    wire [NE*RW-1:0]     auto_role;
    wire [ND-1:0]        auto_gm;
    wire [NE-1:0]        stored;
    reg                  store_valid;
    reg  [7:0]           store_entry;
    reg  [207:0]         store_vector;
    reg                  clear_valid;
    reg  [7:0]           clear_entry;

    // Cycle time base
    reg  [31:0]          now_reg;

    // Roles
    reg  [NE*RW-1:0]     role_next;
    reg  [ND-1:0]        is_gm_next;
    reg  [`ATW_IRQ_W-1:0] irq_next;

    // Descriptor intake
    wire [NP-1:0]        arb_grant;
    wire [ARB_W-1:0]     arb_index;
    wire                 arb_valid;
    wire                 intake;
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [DW-1:0]        desc_pick;
    wire [`ATW_PORTID_W-1:0] pick_source;
    wire [15:0]          pick_flags;
    wire [BW-1:0]        pick_body;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                  eval_valid_reg;
    reg  [PW-1:0]        eval_port_reg;
    reg  [3:0]           eval_type_reg;
    reg  [DMW-1:0]       eval_dom_reg;
    reg  [`ATW_PORTID_W-1:0] eval_source_reg;
    reg  [7:0]           eval_flags_reg;
    reg  [EW-1:0]        eval_port_epoch_reg;
    reg  [EW-1:0]        eval_dom_epoch_reg;
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [TRACE_BODY_W-1:0] eval_body_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    // Scanner over domain and port
    reg  [DMW-1:0]       scan_dom_reg;
    reg  [DMW-1:0]       scan_dom_next;
    reg  [PW-1:0]        scan_port_reg;
    reg  [PW-1:0]        scan_port_next;

    // State per domain and port
    reg  [NE*32-1:0]     rx_deadline_reg;
    reg  [NE*32-1:0]     rx_deadline_next;
    reg  [NE-1:0]        rx_armed_reg;
    reg  [NE-1:0]        rx_armed_next;
    reg  [NE-1:0]        rx_expired_reg;
    reg  [NE-1:0]        rx_expired_next;
    reg  [NE*16-1:0]     ann_seq_reg;
    reg  [NE*16-1:0]     ann_seq_next;
    reg  [NE*16-1:0]     sig_seq_reg;
    reg  [NE*16-1:0]     sig_seq_next;
    reg  [NE-1:0]        ann_pending_reg;
    reg  [NE-1:0]        ann_pending_next;
    reg  [NE-1:0]        sig_pending_reg;
    reg  [NE-1:0]        sig_pending_next;

    // State per domain
    reg  [ND*32-1:0]     ann_deadline_reg;
    reg  [ND*32-1:0]     ann_deadline_next;
    reg  [ND*32-1:0]     sig_deadline_reg;
    reg  [ND*32-1:0]     sig_deadline_next;
    reg  [ND-1:0]        gm_valid_reg;
    reg  [ND-1:0]        gm_valid_next;
    reg  [ND*PW-1:0]     gm_port_reg;
    reg  [ND*PW-1:0]     gm_port_next;
    reg  [ND*8-1:0]      gm_priority1_reg;
    reg  [ND*8-1:0]      gm_priority1_next;
    reg  [ND*8-1:0]      gm_priority2_reg;
    reg  [ND*8-1:0]      gm_priority2_next;
    reg  [ND*32-1:0]     gm_quality_reg;
    reg  [ND*32-1:0]     gm_quality_next;
    reg  [ND*64-1:0]     gm_id_reg;
    reg  [ND*64-1:0]     gm_id_next;
    reg  [ND*16-1:0]     gm_steps_reg;
    reg  [ND*16-1:0]     gm_steps_next;
    reg  [ND*8-1:0]      gm_time_source_reg;
    reg  [ND*8-1:0]      gm_time_source_next;
    reg  [ND*16-1:0]     gm_utc_offset_reg;
    reg  [ND*16-1:0]     gm_utc_offset_next;
    reg  [ND*8-1:0]      gm_flags_reg;
    reg  [ND*8-1:0]      gm_flags_next;
    reg  [ND-1:0]        trace_held_reg;
    reg  [ND-1:0]        trace_held_next;
    reg  [ND*PW-1:0]     trace_port_reg;
    reg  [ND*PW-1:0]     trace_port_next;
    reg  [ND*3-1:0]      trace_slot_reg;
    reg  [ND*3-1:0]      trace_slot_next;
    reg  [ND*7-1:0]      trace_len_reg;
    reg  [ND*7-1:0]      trace_len_next;
    reg  [ND-1:0]        trace_none_reg;
    reg  [ND-1:0]        trace_none_next;
    reg  [ND-1:0]        age_reg;
    reg  [ND-1:0]        age_next;
    reg  [ND-1:0]        sync_loss_prev_reg;

    // Outputs
    reg  [NP-1:0]        ann_valid_next;
    reg  [NP*QW-1:0]     ann_data_next;
    reg  [NP-1:0]        sig_valid_next;
    reg  [NP*QW-1:0]     sig_data_next;
    reg                  tr_valid_next;
    reg  [PW-1:0]        tr_port_next;
    reg  [2:0]           tr_slot_next;
    reg  [DMW-1:0]       tr_dom_next;
    reg                  tr_commit_next;

    // Evaluation of one descriptor
    reg                  eval_dom_ok;
    reg                  eval_is_announce;
    reg                  eval_is_signaling;
    reg                  eval_port_stale;
    reg                  eval_dom_stale;
    reg                  eval_own;
    reg                  eval_steps_bad;
    reg                  eval_loop;
    reg                  eval_slave;
    reg                  eval_record;
    reg                  eval_store;
    reg                  eval_enabled;
    reg  [15:0]          eval_steps_limit;
    reg  [EW-1:0]        eval_port_epoch_now;
    reg  [EW-1:0]        eval_dom_epoch_now;
    reg  [RW-1:0]        eval_role;
    reg  [31:0]          eval_timeout;

    // Scanner step
    reg  [31:0]          scan_ann_left;
    reg  [31:0]          scan_sig_left;
    reg  [31:0]          scan_rx_left;
    reg  [RW-1:0]        scan_role;
    reg                  scan_drop;
    reg                  scan_relay_ok;
    reg  [15:0]          scan_steps;
    reg  [QW-1:0]        request;
    reg  [BW-1:0]        body;

    atw_bmca_regs #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_regs (
        .clk                 (clk),
        .rst_n               (rst_n),
        .reg_valid           (reg_valid),
        .reg_write           (reg_write),
        .reg_addr            (reg_addr),
        .reg_wdata           (reg_wdata),
        .reg_rdata           (reg_rdata),
        .reg_hit             (reg_hit),
        .cfg_gm              (cfg_gm),
        .cfg_sig_enable      (cfg_sig_enable),
        .cfg_auto            (cfg_auto),
        .cfg_priority1       (cfg_priority1),
        .cfg_priority2       (cfg_priority2),
        .cfg_quality         (cfg_quality),
        .cfg_port_role       (cfg_port_role),
        .cfg_ann_interval    (cfg_ann_interval),
        .cfg_ann_log_interval(cfg_ann_log_interval),
        .cfg_ann_timeout     (cfg_ann_timeout),
        .cfg_steps_limit     (cfg_steps_limit),
        .cfg_time_source     (cfg_time_source),
        .cfg_sig_interval    (cfg_sig_interval),
        .cfg_sig_log_interval(cfg_sig_log_interval),
        .role                (role),
        .gm_info             (gm_info),
        .gm_quality          (gm_quality_reg),
        .gm_id               (gm_id_reg),
        .gm_steps            (gm_steps_reg),
        .gm_time_source      (gm_time_info),
        .count_inc           (count_inc)
    );

    // Pack status words
    always @(*) begin
        for (d = 0; d < ND; d = d + 1) begin
            gm_info[d*32 +: 32] = {8'd0, gm_priority2_reg[d*8 +: 8], gm_priority1_reg[d*8 +: 8],
                                   2'd0, servo_unusable[d], sync_loss[d],
                                   gm_port_reg[d*PW +: PW], gm_valid_reg[d]};
            gm_time_info[d*32 +: 32] = {gm_flags_reg[d*8 +: 8], gm_time_source_reg[d*8 +: 8],
                                        gm_utc_offset_reg[d*16 +: 16]};
        end
    end

    // Resolve roles, a port without asCapable or in reset is disabled
    always @(*) begin
        for (d = 0; d < ND; d = d + 1) begin
            is_gm_next[d] = (cfg_auto[d] ? auto_gm[d] : cfg_gm[d]) && !dom_rst[d];
            own_system[d*112 +: 112] = {cfg_priority1[d*8 +: 8], cfg_quality[d*32 +: 32],
                                        cfg_priority2[d*8 +: 8], cfg_clock_id};
            for (p = 0; p < NP; p = p + 1) begin
                port_enable[d*NP + p] = !port_rst[p] && as_capable[p] && !dom_rst[d] &&
                                        (cfg_port_role[(d*NP + p)*RW +: RW] != `ATW_ROLE_DISABLED);
                if (!port_enable[d*NP + p]) begin
                    role_next[(d*NP + p)*RW +: RW] = `ATW_ROLE_DISABLED;
                end else if (cfg_auto[d]) begin
                    role_next[(d*NP + p)*RW +: RW] = auto_role[(d*NP + p)*RW +: RW];
                end else begin
                    role_next[(d*NP + p)*RW +: RW] = cfg_port_role[(d*NP + p)*RW +: RW];
                end
            end
        end
    end

    // Rank received vectors when the domain chooses its own roles
    atw_bmca_cmp #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_cmp (
        .clk         (clk),
        .rst_n       (rst_n),
        .port_rst    (port_rst),
        .dom_rst     (dom_rst),
        .cfg_clock_id(cfg_clock_id),
        .own_system  (own_system),
        .port_enable (port_enable),
        .store_valid (store_valid),
        .store_entry (store_entry),
        .store_vector(store_vector),
        .clear_valid (clear_valid),
        .clear_entry (clear_entry),
        .auto_role   (auto_role),
        .auto_gm     (auto_gm),
        .stored      (stored)
    );

    // Take one descriptor when the evaluation stage is free
    atw_rr_arb #(
        .N(NP)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (desc_valid),
        .advance    (intake),
        .grant      (arb_grant),
        .grant_index(arb_index),
        .grant_valid(arb_valid)
    );

    assign intake = arb_valid && !eval_valid_reg;
    assign pick_source = desc_pick[`ATW_D_SRC_ID];
    assign pick_flags = desc_pick[`ATW_D_FLAGS];
    assign pick_body = desc_pick[`ATW_D_BODY];

    always @(*) begin
        desc_ready = intake ? arb_grant : {NP{1'b0}};
        desc_pick = desc_data[0 +: DW];
        for (p = 0; p < NP; p = p + 1) begin
            if (arb_index == p[ARB_W-1:0]) begin
                desc_pick = desc_data[p*DW +: DW];
            end
        end
    end

    // Qualify the descriptor under evaluation
    always @(*) begin
        eval_dom_ok = ({1'b0, eval_dom_reg} < ND_LIMIT);
        eval_port_epoch_now = port_epoch[0 +: EW];
        eval_dom_epoch_now = dom_epoch[0 +: EW];
        eval_steps_limit = cfg_steps_limit[0 +: 16];
        eval_timeout = cfg_ann_timeout[0 +: 32];
        eval_role = `ATW_ROLE_DISABLED;
        eval_dom_stale = 1'b1;
        eval_port_stale = 1'b1;
        for (p = 0; p < NP; p = p + 1) begin
            if (eval_port_reg == p[PW-1:0]) begin
                eval_port_epoch_now = port_epoch[p*EW +: EW];
                eval_port_stale = port_rst[p];
            end
        end
        for (d = 0; d < ND; d = d + 1) begin
            if (eval_dom_reg == d[DMW-1:0]) begin
                eval_dom_epoch_now = dom_epoch[d*EW +: EW];
                eval_steps_limit = cfg_steps_limit[d*16 +: 16];
                eval_timeout = cfg_ann_timeout[d*32 +: 32];
                eval_dom_stale = dom_rst[d];
                for (p = 0; p < NP; p = p + 1) begin
                    if (eval_port_reg == p[PW-1:0]) begin
                        eval_role = role[(d*NP + p)*RW +: RW];
                    end
                end
            end
        end
        eval_port_stale = eval_port_stale || (eval_port_epoch_reg != eval_port_epoch_now);
        eval_dom_stale = eval_dom_stale || !eval_dom_ok || (eval_dom_epoch_reg != eval_dom_epoch_now);
        eval_is_announce = (eval_type_reg == `ATW_MSG_ANNOUNCE);
        eval_is_signaling = (eval_type_reg == `ATW_MSG_SIGNALING);
        eval_own = (eval_source_reg[`ATW_PORTID_CLK] == cfg_clock_id);
        eval_steps_bad = (eval_body_reg[`ATW_B_STEPS] >= eval_steps_limit);
        eval_loop = eval_body_reg[`ATW_B_TR_OWN_ID];
        eval_slave = (eval_role == `ATW_ROLE_SLAVE);
        eval_record = eval_valid_reg && eval_is_announce && !eval_port_stale && !eval_dom_stale &&
                      !eval_own && !eval_steps_bad && !eval_loop && eval_slave;
        eval_enabled = 1'b0;
        store_entry = {6'd0, eval_dom_reg} * NP_BYTE + {5'd0, eval_port_reg};
        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                if ((eval_dom_reg == d[DMW-1:0]) && (eval_port_reg == p[PW-1:0])) begin
                    eval_enabled = cfg_auto[d] && port_enable[d*NP + p];
                end
            end
        end
        eval_store = eval_valid_reg && eval_is_announce && !eval_port_stale && !eval_dom_stale &&
                     !eval_own && !eval_steps_bad && !eval_loop && eval_enabled;
        store_valid = eval_store;
        store_vector = {eval_body_reg[`ATW_B_PRIO1], eval_body_reg[`ATW_B_QUALITY], eval_body_reg[`ATW_B_PRIO2],
                        eval_body_reg[`ATW_B_GM_ID], eval_body_reg[`ATW_B_STEPS], eval_source_reg};
    end

    // Engine state update
    always @(*) begin
        rx_deadline_next = rx_deadline_reg;
        rx_armed_next = rx_armed_reg;
        rx_expired_next = rx_expired_reg;
        ann_seq_next = ann_seq_reg;
        sig_seq_next = sig_seq_reg;
        ann_pending_next = ann_pending_reg;
        sig_pending_next = sig_pending_reg;
        ann_deadline_next = ann_deadline_reg;
        sig_deadline_next = sig_deadline_reg;
        gm_valid_next = gm_valid_reg;
        gm_port_next = gm_port_reg;
        gm_priority1_next = gm_priority1_reg;
        gm_priority2_next = gm_priority2_reg;
        gm_quality_next = gm_quality_reg;
        gm_id_next = gm_id_reg;
        gm_steps_next = gm_steps_reg;
        gm_time_source_next = gm_time_source_reg;
        gm_utc_offset_next = gm_utc_offset_reg;
        gm_flags_next = gm_flags_reg;
        trace_held_next = trace_held_reg;
        trace_port_next = trace_port_reg;
        trace_slot_next = trace_slot_reg;
        trace_len_next = trace_len_reg;
        trace_none_next = trace_none_reg;
        age_next = age_reg;
        scan_dom_next = scan_dom_reg;
        scan_port_next = scan_port_reg;
        ann_valid_next = ann_valid & ~ann_ready;
        ann_data_next = ann_data;
        sig_valid_next = sig_valid & ~sig_ready;
        sig_data_next = sig_data;
        tr_valid_next = 1'b0;
        tr_port_next = tr_port;
        tr_slot_next = tr_slot;
        tr_dom_next = tr_dom;
        tr_commit_next = 1'b0;
        count_inc = {ND*8{1'b0}};
        irq_next = {`ATW_IRQ_W{1'b0}};
        clear_valid = 1'b0;
        clear_entry = 8'd0;
        scan_ann_left = 32'd0;
        scan_sig_left = 32'd0;
        scan_rx_left = 32'd0;
        scan_role = `ATW_ROLE_DISABLED;
        scan_drop = 1'b0;
        scan_relay_ok = 1'b0;
        scan_steps = 16'd0;
        request = {QW{1'b0}};
        body = {BW{1'b0}};
        e = 0;

        // Flag a role change
        if (role_next != role) begin
            irq_next[`ATW_IRQ_ROLE] = 1'b1;
        end

        if (eval_valid_reg) begin
            // Count receipt and discards
            for (d = 0; d < ND; d = d + 1) begin
                if ((eval_dom_reg == d[DMW-1:0]) && !eval_port_stale && !eval_dom_stale) begin
                    count_inc[d*8 + C_RX_ANNOUNCE] = eval_is_announce;
                    count_inc[d*8 + C_DISCARD_OWN] = eval_is_announce && eval_own;
                    count_inc[d*8 + C_DISCARD_STEPS] = eval_is_announce && !eval_own && eval_steps_bad;
                    count_inc[d*8 + C_DISCARD_LOOP] = eval_is_announce && !eval_own && !eval_steps_bad && eval_loop;
                    count_inc[d*8 + C_RX_SIGNALING] = eval_is_signaling;
                end
            end

            // Commit or release the received trace
            if (eval_is_announce && eval_body_reg[`ATW_B_TR_VALID] && !eval_port_stale) begin
                tr_valid_next = 1'b1;
                tr_port_next = eval_port_reg;
                tr_slot_next = eval_body_reg[`ATW_B_TR_SLOT];
                tr_dom_next = eval_dom_reg;
                tr_commit_next = eval_record;
            end

            // Restart the receipt timeout of a port whose vector is ranked
            for (d = 0; d < ND; d = d + 1) begin
                for (p = 0; p < NP; p = p + 1) begin
                    if (eval_store && (eval_dom_reg == d[DMW-1:0]) && (eval_port_reg == p[PW-1:0])) begin
                        e = d*NP + p;
                        rx_deadline_next[e*32 +: 32] = now_reg + eval_timeout;
                        rx_armed_next[e] = 1'b1;
                        rx_expired_next[e] = 1'b0;
                    end
                end
            end

            // Record the grandmaster data of a qualified Announce on a slave port
            for (d = 0; d < ND; d = d + 1) begin
                if (eval_record && (eval_dom_reg == d[DMW-1:0])) begin
                    // Drop the old commit when the new Announce brings no slot
                    if (!eval_body_reg[`ATW_B_TR_VALID] && trace_held_reg[d]) begin
                        tr_valid_next = 1'b1;
                        tr_port_next = trace_port_reg[d*PW +: PW];
                        tr_slot_next = trace_slot_reg[d*3 +: 3];
                        tr_dom_next = d[DMW-1:0];
                        tr_commit_next = 1'b0;
                    end
                    gm_valid_next[d] = 1'b1;
                    gm_port_next[d*PW +: PW] = eval_port_reg;
                    gm_priority1_next[d*8 +: 8] = eval_body_reg[`ATW_B_PRIO1];
                    gm_priority2_next[d*8 +: 8] = eval_body_reg[`ATW_B_PRIO2];
                    gm_quality_next[d*32 +: 32] = eval_body_reg[`ATW_B_QUALITY];
                    gm_id_next[d*64 +: 64] = eval_body_reg[`ATW_B_GM_ID];
                    gm_steps_next[d*16 +: 16] = eval_body_reg[`ATW_B_STEPS];
                    gm_time_source_next[d*8 +: 8] = eval_body_reg[`ATW_B_TIME_SOURCE];
                    gm_utc_offset_next[d*16 +: 16] = eval_body_reg[`ATW_B_UTC_OFFSET];
                    gm_flags_next[d*8 +: 8] = eval_flags_reg;
                    trace_held_next[d] = eval_body_reg[`ATW_B_TR_VALID];
                    trace_port_next[d*PW +: PW] = eval_port_reg;
                    trace_slot_next[d*3 +: 3] = eval_body_reg[`ATW_B_TR_SLOT];
                    trace_len_next[d*7 +: 7] = eval_body_reg[`ATW_B_TR_LEN];
                    // A trace that was not stored cannot be relayed, so the relay sends none
                    trace_none_next[d] = eval_body_reg[`ATW_B_TR_OVERFLOW] ||
                                         (!eval_body_reg[`ATW_B_TR_VALID] && (eval_body_reg[`ATW_B_TR_LEN] != 7'd0));
                    age_next[d] = 1'b0;
                    for (p = 0; p < NP; p = p + 1) begin
                        if (eval_port_reg == p[PW-1:0]) begin
                            e = d*NP + p;
                            rx_deadline_next[e*32 +: 32] = now_reg + eval_timeout;
                            rx_armed_next[e] = 1'b1;
                            rx_expired_next[e] = 1'b0;
                        end
                    end
                end
            end
        end else begin
            // Advance the scanner
            if (scan_port_reg == LAST_PORT) begin
                scan_port_next = {PW{1'b0}};
                scan_dom_next = (scan_dom_reg == LAST_DOM) ? {DMW{1'b0}} : scan_dom_reg + 1'b1;
            end else begin
                scan_port_next = scan_port_reg + 1'b1;
            end

            for (d = 0; d < ND; d = d + 1) begin
                if (scan_dom_reg == d[DMW-1:0]) begin
                    // Start the Announce and Signaling intervals of the domain
                    if (scan_port_reg == {PW{1'b0}}) begin
                        // Restart a wait that is longer than its register, so a lowered interval acts at once
                        scan_ann_left = ann_deadline_reg[d*32 +: 32] - now_reg;
                        scan_sig_left = sig_deadline_reg[d*32 +: 32] - now_reg;
                        if (scan_ann_left[31] || (scan_ann_left == 32'd0)) begin
                            ann_deadline_next[d*32 +: 32] = now_reg + cfg_ann_interval[d*32 +: 32];
                            for (p = 0; p < NP; p = p + 1) begin
                                if (role[(d*NP + p)*RW +: RW] == `ATW_ROLE_MASTER) begin
                                    ann_pending_next[d*NP + p] = 1'b1;
                                end
                            end
                        end else if (scan_ann_left > cfg_ann_interval[d*32 +: 32]) begin
                            ann_deadline_next[d*32 +: 32] = now_reg + cfg_ann_interval[d*32 +: 32];
                        end
                        if (scan_sig_left[31] || (scan_sig_left == 32'd0)) begin
                            sig_deadline_next[d*32 +: 32] = now_reg + cfg_sig_interval[d*32 +: 32];
                            for (p = 0; p < NP; p = p + 1) begin
                                if (cfg_sig_enable[d] && !port_rst[p] && !dom_rst[d]) begin
                                    sig_pending_next[d*NP + p] = 1'b1;
                                end
                            end
                        end else if (scan_sig_left > cfg_sig_interval[d*32 +: 32]) begin
                            sig_deadline_next[d*32 +: 32] = now_reg + cfg_sig_interval[d*32 +: 32];
                        end
                        if (age_reg[d]) begin
                            scan_drop = 1'b1;
                            age_next[d] = 1'b0;
                        end
                    end

                    for (p = 0; p < NP; p = p + 1) begin
                        if (scan_port_reg == p[PW-1:0]) begin
                            e = d*NP + p;
                            scan_role = role[e*RW +: RW];
                            scan_rx_left = rx_deadline_reg[e*32 +: 32] - now_reg;

                            // Run the receipt timeout on slave ports, or on every port with a ranked vector when
                            // the domain chooses its roles. A port that stops being slave ages its information.
                            if (scan_role != `ATW_ROLE_SLAVE && gm_valid_reg[d] && (gm_port_reg[d*PW +: PW] == p[PW-1:0])) begin
                                scan_drop = 1'b1;
                            end
                            if (cfg_auto[d] ? !stored[e] : (scan_role != `ATW_ROLE_SLAVE)) begin
                                rx_armed_next[e] = 1'b0;
                                rx_expired_next[e] = 1'b0;
                            end else if (!cfg_auto[d] && !rx_armed_reg[e] && !rx_expired_reg[e]) begin
                                rx_armed_next[e] = 1'b1;
                                rx_deadline_next[e*32 +: 32] = now_reg + cfg_ann_timeout[d*32 +: 32];
                            end else if (rx_armed_reg[e] && scan_rx_left > cfg_ann_timeout[d*32 +: 32] &&
                                         !scan_rx_left[31]) begin
                                rx_deadline_next[e*32 +: 32] = now_reg + cfg_ann_timeout[d*32 +: 32];
                            end else if (rx_armed_reg[e] && (scan_rx_left[31] || (scan_rx_left == 32'd0))) begin
                                rx_armed_next[e] = 1'b0;
                                rx_expired_next[e] = 1'b1;
                                count_inc[d*8 + C_ANN_TIMEOUT] = 1'b1;
                                irq_next[`ATW_IRQ_ANN_TIMEOUT] = 1'b1;
                                clear_valid = 1'b1;
                                clear_entry = e[7:0];
                                if (gm_valid_reg[d] && (gm_port_reg[d*PW +: PW] == p[PW-1:0])) begin
                                    scan_drop = 1'b1;
                                end
                            end

                            // Queue an Announce
                            scan_relay_ok = is_gm[d] || gm_valid_reg[d];
                            scan_steps = (gm_steps_reg[d*16 +: 16] == 16'hFFFF) ? 16'hFFFF :
                                         gm_steps_reg[d*16 +: 16] + 16'd1;
                            if (ann_pending_reg[e] && !ann_valid[p]) begin
                                ann_pending_next[e] = 1'b0;
                                if (scan_role == `ATW_ROLE_MASTER && scan_relay_ok) begin
                                    body = {BW{1'b0}};
                                    if (is_gm[d]) begin
                                        body[`ATW_B_UTC_OFFSET] = cfg_time_source[d*32 +: 16];
                                        body[`ATW_B_TIME_SOURCE] = cfg_time_source[d*32 + 16 +: 8];
                                        body[`ATW_B_PRIO1] = cfg_priority1[d*8 +: 8];
                                        body[`ATW_B_PRIO2] = cfg_priority2[d*8 +: 8];
                                        body[`ATW_B_QUALITY] = cfg_quality[d*32 +: 32];
                                        body[`ATW_B_GM_ID] = cfg_clock_id;
                                        body[`ATW_B_STEPS] = 16'd0;
                                        body[`ATW_B_TR_VALID] = 1'b1;
                                    end else begin
                                        body[`ATW_B_UTC_OFFSET] = gm_utc_offset_reg[d*16 +: 16];
                                        body[`ATW_B_TIME_SOURCE] = gm_time_source_reg[d*8 +: 8];
                                        body[`ATW_B_PRIO1] = gm_priority1_reg[d*8 +: 8];
                                        body[`ATW_B_PRIO2] = gm_priority2_reg[d*8 +: 8];
                                        body[`ATW_B_QUALITY] = gm_quality_reg[d*32 +: 32];
                                        body[`ATW_B_GM_ID] = gm_id_reg[d*64 +: 64];
                                        body[`ATW_B_STEPS] = scan_steps;
                                        // An empty received trace is relayed as the own clockIdentity only
                                        body[`ATW_B_TR_VALID] = !trace_none_reg[d];
                                        body[`ATW_B_TR_OVERFLOW] = trace_none_reg[d];
                                        body[`ATW_B_TR_PORT] = trace_port_reg[d*PW +: PW];
                                        body[`ATW_B_TR_SLOT] = trace_slot_reg[d*3 +: 3];
                                        body[`ATW_B_TR_LEN] = trace_held_reg[d] ? trace_len_reg[d*7 +: 7] : 7'd0;
                                    end
                                    request = {QW{1'b0}};
                                    request[`ATW_Q_HANDLE] = {4'd0, d[DMW-1:0], `ATW_MSG_ANNOUNCE, `ATW_ENG_BMCA};
                                    request[`ATW_Q_TYPE] = `ATW_MSG_ANNOUNCE;
                                    request[`ATW_Q_DOM] = d[DMW-1:0];
                                    request[`ATW_Q_DOMAIN_NUM] = cfg_dom_number[d*8 +: 8];
                                    request[`ATW_Q_MAJOR_SDO] = cfg_dom_major_sdo[d*4 +: 4];
                                    request[`ATW_Q_MINOR_SDO] = cfg_dom_minor_sdo[d*8 +: 8];
                                    request[`ATW_Q_SEQ] = ann_seq_reg[e*16 +: 16];
                                    request[`ATW_Q_FLAGS] = {8'd0, is_gm[d] ? cfg_time_source[d*32 + 24 +: 8] :
                                                                              gm_flags_reg[d*8 +: 8]};
                                    request[`ATW_Q_LOG_INT] = cfg_ann_log_interval[d*8 +: 8];
                                    request[`ATW_Q_PORT_EPOCH] = port_epoch[p*EW +: EW];
                                    request[`ATW_Q_DOM_EPOCH] = dom_epoch[d*EW +: EW];
                                    request[`ATW_Q_BODY] = body;
                                    ann_valid_next[p] = 1'b1;
                                    ann_data_next[p*QW +: QW] = request;
                                    ann_seq_next[e*16 +: 16] = ann_seq_reg[e*16 +: 16] + 16'd1;
                                    count_inc[d*8 + C_TX_ANNOUNCE] = 1'b1;
                                end
                            end

                            // Queue a gPTP-capable Signaling message
                            if (sig_pending_reg[e] && !sig_valid[p]) begin
                                sig_pending_next[e] = 1'b0;
                                body = {BW{1'b0}};
                                body[`ATW_B_TARGET_ID] = TARGET_ALL;
                                body[`ATW_B_SIG_SUBTYPE] = SUBTYPE_GPTP_CAP[7:0];
                                body[`ATW_B_SIG_INT0] = cfg_sig_log_interval[d*8 +: 8];
                                request = {QW{1'b0}};
                                request[`ATW_Q_HANDLE] = {4'd0, d[DMW-1:0], `ATW_MSG_SIGNALING, `ATW_ENG_BMCA};
                                request[`ATW_Q_TYPE] = `ATW_MSG_SIGNALING;
                                request[`ATW_Q_DOM] = d[DMW-1:0];
                                request[`ATW_Q_DOMAIN_NUM] = cfg_dom_number[d*8 +: 8];
                                request[`ATW_Q_MAJOR_SDO] = cfg_dom_major_sdo[d*4 +: 4];
                                request[`ATW_Q_MINOR_SDO] = cfg_dom_minor_sdo[d*8 +: 8];
                                request[`ATW_Q_SEQ] = sig_seq_reg[e*16 +: 16];
                                request[`ATW_Q_LOG_INT] = LOG_INT_SIGNALING;
                                request[`ATW_Q_PORT_EPOCH] = port_epoch[p*EW +: EW];
                                request[`ATW_Q_DOM_EPOCH] = dom_epoch[d*EW +: EW];
                                request[`ATW_Q_BODY] = body;
                                sig_valid_next[p] = 1'b1;
                                sig_data_next[p*QW +: QW] = request;
                                sig_seq_next[e*16 +: 16] = sig_seq_reg[e*16 +: 16] + 16'd1;
                                count_inc[d*8 + C_TX_SIGNALING] = 1'b1;
                            end
                        end
                    end

                    // Age the domain information and release its committed trace
                    if (scan_drop) begin
                        gm_valid_next[d] = 1'b0;
                        trace_held_next[d] = 1'b0;
                        if (trace_held_reg[d]) begin
                            tr_valid_next = 1'b1;
                            tr_port_next = trace_port_reg[d*PW +: PW];
                            tr_slot_next = trace_slot_reg[d*3 +: 3];
                            tr_dom_next = d[DMW-1:0];
                            tr_commit_next = 1'b0;
                        end
                    end
                end
            end
        end

        // Age a domain on loss of Sync and on domain reset
        for (d = 0; d < ND; d = d + 1) begin
            if ((sync_loss[d] && !sync_loss_prev_reg[d]) || (dom_rst[d] && (gm_valid_reg[d] || trace_held_reg[d]))) begin
                age_next[d] = 1'b1;
            end
            if (dom_rst[d]) begin
                gm_valid_next[d] = 1'b0;
                for (p = 0; p < NP; p = p + 1) begin
                    ann_pending_next[d*NP + p] = 1'b0;
                    sig_pending_next[d*NP + p] = 1'b0;
                end
            end
        end

        // Port reset drops the information learnt there, the store has already freed the trace
        for (p = 0; p < NP; p = p + 1) begin
            if (port_rst[p]) begin
                ann_valid_next[p] = 1'b0;
                sig_valid_next[p] = 1'b0;
                for (d = 0; d < ND; d = d + 1) begin
                    ann_pending_next[d*NP + p] = 1'b0;
                    sig_pending_next[d*NP + p] = 1'b0;
                    if (gm_port_reg[d*PW +: PW] == p[PW-1:0]) begin
                        gm_valid_next[d] = 1'b0;
                    end
                    if (trace_port_next[d*PW +: PW] == p[PW-1:0]) begin
                        trace_held_next[d] = 1'b0;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            now_reg <= 32'd0;
            role <= {NE*RW{1'b0}};
            is_gm <= {ND{1'b0}};
            irq_event <= {`ATW_IRQ_W{1'b0}};
            eval_valid_reg <= 1'b0;
            eval_port_reg <= {PW{1'b0}};
            eval_type_reg <= 4'd0;
            eval_dom_reg <= {DMW{1'b0}};
            eval_source_reg <= {`ATW_PORTID_W{1'b0}};
            eval_flags_reg <= 8'd0;
            eval_port_epoch_reg <= {EW{1'b0}};
            eval_dom_epoch_reg <= {EW{1'b0}};
            eval_body_reg <= {TRACE_BODY_W{1'b0}};
            scan_dom_reg <= {DMW{1'b0}};
            scan_port_reg <= {PW{1'b0}};
            rx_deadline_reg <= {NE*32{1'b0}};
            rx_armed_reg <= {NE{1'b0}};
            rx_expired_reg <= {NE{1'b0}};
            ann_seq_reg <= {NE*16{1'b0}};
            sig_seq_reg <= {NE*16{1'b0}};
            ann_pending_reg <= {NE{1'b0}};
            sig_pending_reg <= {NE{1'b0}};
            ann_deadline_reg <= {ND*32{1'b0}};
            sig_deadline_reg <= {ND*32{1'b0}};
            gm_valid_reg <= {ND{1'b0}};
            gm_port_reg <= {ND*PW{1'b0}};
            gm_priority1_reg <= {ND*8{1'b0}};
            gm_priority2_reg <= {ND*8{1'b0}};
            gm_quality_reg <= {ND*32{1'b0}};
            gm_id_reg <= {ND*64{1'b0}};
            gm_steps_reg <= {ND*16{1'b0}};
            gm_time_source_reg <= {ND*8{1'b0}};
            gm_utc_offset_reg <= {ND*16{1'b0}};
            gm_flags_reg <= {ND*8{1'b0}};
            trace_held_reg <= {ND{1'b0}};
            trace_port_reg <= {ND*PW{1'b0}};
            trace_slot_reg <= {ND*3{1'b0}};
            trace_len_reg <= {ND*7{1'b0}};
            trace_none_reg <= {ND{1'b0}};
            age_reg <= {ND{1'b0}};
            sync_loss_prev_reg <= {ND{1'b0}};
            ann_valid <= {NP{1'b0}};
            ann_data <= {NP*QW{1'b0}};
            sig_valid <= {NP{1'b0}};
            sig_data <= {NP*QW{1'b0}};
            tr_valid <= 1'b0;
            tr_port <= {PW{1'b0}};
            tr_slot <= 3'd0;
            tr_dom <= {DMW{1'b0}};
            tr_commit <= 1'b0;
        end else begin
            now_reg <= now_reg + 32'd1;
            role <= role_next;
            is_gm <= is_gm_next;
            irq_event <= irq_next;
            eval_valid_reg <= intake;
            if (intake) begin
                eval_port_reg <= {{(PW-ARB_W){1'b0}}, arb_index};
                eval_type_reg <= desc_pick[`ATW_D_TYPE];
                eval_dom_reg <= desc_pick[`ATW_D_DOM];
                eval_source_reg <= pick_source;
                eval_flags_reg <= pick_flags[7:0];
                eval_port_epoch_reg <= desc_pick[`ATW_D_PORT_EPOCH];
                eval_dom_epoch_reg <= desc_pick[`ATW_D_DOM_EPOCH];
                eval_body_reg <= pick_body[TRACE_BODY_W-1:0];
            end
            scan_dom_reg <= scan_dom_next;
            scan_port_reg <= scan_port_next;
            rx_deadline_reg <= rx_deadline_next;
            rx_armed_reg <= rx_armed_next;
            rx_expired_reg <= rx_expired_next;
            ann_seq_reg <= ann_seq_next;
            sig_seq_reg <= sig_seq_next;
            ann_pending_reg <= ann_pending_next;
            sig_pending_reg <= sig_pending_next;
            ann_deadline_reg <= ann_deadline_next;
            sig_deadline_reg <= sig_deadline_next;
            gm_valid_reg <= gm_valid_next;
            gm_port_reg <= gm_port_next;
            gm_priority1_reg <= gm_priority1_next;
            gm_priority2_reg <= gm_priority2_next;
            gm_quality_reg <= gm_quality_next;
            gm_id_reg <= gm_id_next;
            gm_steps_reg <= gm_steps_next;
            gm_time_source_reg <= gm_time_source_next;
            gm_utc_offset_reg <= gm_utc_offset_next;
            gm_flags_reg <= gm_flags_next;
            trace_held_reg <= trace_held_next;
            trace_port_reg <= trace_port_next;
            trace_slot_reg <= trace_slot_next;
            trace_len_reg <= trace_len_next;
            trace_none_reg <= trace_none_next;
            age_reg <= age_next;
            sync_loss_prev_reg <= sync_loss;
            ann_valid <= ann_valid_next;
            ann_data <= ann_data_next;
            sig_valid <= sig_valid_next;
            sig_data <= sig_data_next;
            tr_valid <= tr_valid_next;
            tr_port <= tr_port_next;
            tr_slot <= tr_slot_next;
            tr_dom <= tr_dom_next;
            tr_commit <= tr_commit_next;
        end
    end

endmodule
