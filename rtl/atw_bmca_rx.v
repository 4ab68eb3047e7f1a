// BMCA receive side

`include "atw_defs.vh"

module atw_bmca_rx #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [               NUM_PORTS-1:0] port_rst,
    input wire [  NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [                        31:0] now,

    // Configuration
    input wire [  `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [   NUM_DOMAINS-1:0] cfg_auto,
    input wire [NUM_DOMAINS*32-1:0] cfg_ann_timeout,
    input wire [NUM_DOMAINS*16-1:0] cfg_steps_limit,
    input wire [NUM_DOMAINS*32-1:0] cfg_sig_timeout,

    // Announce and Signaling descriptors per port
    input  wire [                 NUM_PORTS-1:0] desc_valid,
    output wire [                 NUM_PORTS-1:0] desc_req,
    input  wire [                 NUM_PORTS-1:0] desc_grant,
    input  wire [                 NUM_PORTS-1:0] desc_word_valid,
    input  wire [NUM_PORTS*`ATW_DESC_WORD_W-1:0] desc_word_data,
    input  wire [                 NUM_PORTS-1:0] desc_word_last,
    input  wire [                 NUM_PORTS-1:0] desc_word_drop,

    // Roles in force and the data-set comparison
    input  wire [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input  wire [            NUM_DOMAINS*NUM_PORTS-1:0] port_enable,
    input  wire [            NUM_DOMAINS*NUM_PORTS-1:0] stored,
    output wire                                         store_valid,
    output wire [                                  7:0] store_entry,
    output wire [                                208:0] store_vector,
    output reg                                          clear_valid,
    output reg  [                                  7:0] clear_entry,

    // Loss of Sync ages the domain
    input wire [NUM_DOMAINS-1:0] sync_loss,

    // PathTrace commit and release
    output reg                         tr_valid,
    output reg [      `ATW_PORT_W-1:0] tr_port,
    output reg [`ATW_TRACE_SLOT_W-1:0] tr_slot,
    output reg [       `ATW_DOM_W-1:0] tr_dom,
    output reg                         tr_commit,

    // Recorded grandmaster information per domain
    output reg [                  NUM_DOMAINS-1:0] gm_valid,
    output reg [      NUM_DOMAINS*`ATW_PORT_W-1:0] gm_port,
    output reg [                NUM_DOMAINS*8-1:0] gm_priority1,
    output reg [                NUM_DOMAINS*8-1:0] gm_priority2,
    output reg [               NUM_DOMAINS*32-1:0] gm_quality,
    output reg [               NUM_DOMAINS*64-1:0] gm_id,
    output reg [               NUM_DOMAINS*16-1:0] gm_steps,
    output reg [                NUM_DOMAINS*8-1:0] gm_time_source,
    output reg [               NUM_DOMAINS*16-1:0] gm_utc_offset,
    output reg [                NUM_DOMAINS*8-1:0] gm_flags,
    output reg [                  NUM_DOMAINS-1:0] trace_held,
    output reg [      NUM_DOMAINS*`ATW_PORT_W-1:0] trace_port,
    output reg [NUM_DOMAINS*`ATW_TRACE_SLOT_W-1:0] trace_slot,
    output reg [                NUM_DOMAINS*7-1:0] trace_len,
    output reg [                  NUM_DOMAINS-1:0] trace_none,

    // Neighbour capabilities from Signaling
    output reg [NUM_DOMAINS*NUM_PORTS-1:0] nbr_gptp,
    output reg [NUM_DOMAINS*NUM_PORTS-1:0] nbr_one_step,

    output reg [NUM_DOMAINS*8-1:0] count_inc,
    output reg                     ann_timeout_event
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NE = ND * NP;
    localparam PW = `ATW_PORT_W;
    localparam DMW = `ATW_DOM_W;
    localparam RW = `ATW_ROLE_W;
    localparam SW = `ATW_TRACE_SLOT_W;
    localparam TRACE_BODY_W = `ATW_DA_BODY_W;
    localparam integer LAST_PORT_INDEX = NP - 1;
    localparam integer LAST_DOM_INDEX = ND - 1;
    localparam [PW-1:0] LAST_PORT = LAST_PORT_INDEX[PW-1:0];
    localparam [DMW-1:0] LAST_DOM = LAST_DOM_INDEX[DMW-1:0];
    localparam SLOT_W = DMW + PW;
    localparam [SLOT_W-1:0] NP_SLOT = NP[SLOT_W-1:0];

    // Counter indices
    localparam C_RX_ANNOUNCE = 0;
    localparam C_DISCARD_STEPS = 1;
    localparam C_DISCARD_OWN = 2;
    localparam C_DISCARD_LOOP = 3;
    localparam C_ANN_TIMEOUT = 4;
    localparam C_RX_SIGNALING = 6;

    integer                    d;
    integer                    p;
    integer                    e;

    // Descriptor under evaluation
    wire                       eval_valid;
    wire    [          PW-1:0] eval_port;
    wire    [         DMW-1:0] eval_dom;
    wire    [             7:0] eval_flags;
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [TRACE_BODY_W-1:0] eval_body;
    wire    [             7:0] eval_sig_flags = eval_body[`ATW_B_SIG_FLAGS];
    /* verilator lint_on UNUSEDSIGNAL */
    wire                       eval_port_stale;
    wire                       eval_dom_stale;
    wire                       eval_is_announce;
    wire                       eval_is_signaling;
    wire                       eval_own;
    wire                       eval_steps_bad;
    wire                       eval_loop;
    wire                       eval_record;
    wire                       eval_gptp_cap;
    wire                       eval_msg_int;
    wire    [            31:0] eval_timeout;
    wire    [            31:0] eval_sig_timeout;

    // Scanner over domain and port
    reg     [         DMW-1:0] scan_dom_reg;
    reg     [         DMW-1:0] scan_dom_next;
    reg     [          PW-1:0] scan_port_reg;
    reg     [          PW-1:0] scan_port_next;
    reg     [            31:0] scan_rx_left;
    reg     [            31:0] scan_sig_left;
    reg                        scan_drop;

    // Domain under the scanner
    reg                        scan_auto;
    reg     [            31:0] scan_ann_timeout;
    reg     [            31:0] scan_sig_timeout;
    reg                        scan_gm_valid;
    reg     [          PW-1:0] scan_gm_port;
    reg                        scan_age;
    reg                        scan_held;
    reg     [          PW-1:0] scan_trace_port;
    reg     [          SW-1:0] scan_trace_slot;

    // Entry visited this cycle, the evaluated descriptor's or else the scanner's
    reg     [         DMW-1:0] slot_dom;
    reg     [          PW-1:0] slot_port;
    reg     [      SLOT_W-1:0] slot;
    reg     [          RW-1:0] slot_role;
    reg                        slot_stored;
    reg     [            31:0] slot_rx_deadline;
    reg                        slot_rx_armed;
    reg                        slot_rx_expired;
    reg     [            31:0] slot_sig_deadline;
    reg                        slot_gptp;
    reg                        slot_one_step;
    reg     [            31:0] rx_restart;
    reg     [            31:0] sig_restart;

    // State of the visited entry after this cycle
    reg     [            31:0] rx_deadline_new;
    reg                        rx_armed_new;
    reg                        rx_expired_new;
    reg     [            31:0] sig_deadline_new;
    reg                        gptp_new;
    reg                        one_step_new;

    // Receipt timeouts per domain and port
    reg     [       NE*32-1:0] rx_deadline_reg;
    reg     [       NE*32-1:0] rx_deadline_next;
    reg     [          NE-1:0] rx_armed_reg;
    reg     [          NE-1:0] rx_armed_next;
    reg     [          NE-1:0] rx_expired_reg;
    reg     [          NE-1:0] rx_expired_next;
    reg     [       NE*32-1:0] sig_deadline_reg;
    reg     [       NE*32-1:0] sig_deadline_next;
    reg     [          NE-1:0] nbr_gptp_next;
    reg     [          NE-1:0] nbr_one_step_next;

    // Recorded information
    reg     [          ND-1:0] gm_valid_next;
    reg     [       ND*PW-1:0] gm_port_next;
    reg     [        ND*8-1:0] gm_priority1_next;
    reg     [        ND*8-1:0] gm_priority2_next;
    reg     [       ND*32-1:0] gm_quality_next;
    reg     [       ND*64-1:0] gm_id_next;
    reg     [       ND*16-1:0] gm_steps_next;
    reg     [        ND*8-1:0] gm_time_source_next;
    reg     [       ND*16-1:0] gm_utc_offset_next;
    reg     [        ND*8-1:0] gm_flags_next;
    reg     [          ND-1:0] trace_held_next;
    reg     [       ND*PW-1:0] trace_port_next;
    reg     [       ND*SW-1:0] trace_slot_next;
    reg     [        ND*7-1:0] trace_len_next;
    reg     [          ND-1:0] trace_none_next;
    reg     [          ND-1:0] age_reg;
    reg     [          ND-1:0] age_next;
    reg     [          ND-1:0] sync_loss_prev_reg;

    // Outputs
    reg                        tr_valid_next;
    reg     [          PW-1:0] tr_port_next;
    reg     [          SW-1:0] tr_slot_next;
    reg     [         DMW-1:0] tr_dom_next;
    reg                        tr_commit_next;
    reg     [        ND*8-1:0] count_inc_next;
    reg                        ann_timeout_next;

    // Qualify one descriptor at a time
    atw_bmca_qual #(
        .NUM_PORTS  (NUM_PORTS),
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_qual (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst),
        .port_epoch       (port_epoch),
        .dom_rst          (dom_rst),
        .dom_epoch        (dom_epoch),
        .cfg_clock_id     (cfg_clock_id),
        .cfg_auto         (cfg_auto),
        .cfg_ann_timeout  (cfg_ann_timeout),
        .cfg_steps_limit  (cfg_steps_limit),
        .cfg_sig_timeout  (cfg_sig_timeout),
        .desc_valid       (desc_valid),
        .desc_req         (desc_req),
        .desc_grant       (desc_grant),
        .desc_word_valid  (desc_word_valid),
        .desc_word_data   (desc_word_data),
        .desc_word_last   (desc_word_last),
        .desc_word_drop   (desc_word_drop),
        .role             (role),
        .port_enable      (port_enable),
        .store_valid      (store_valid),
        .store_entry      (store_entry),
        .store_vector     (store_vector),
        .eval_valid       (eval_valid),
        .eval_port        (eval_port),
        .eval_dom         (eval_dom),
        .eval_flags       (eval_flags),
        .eval_body        (eval_body),
        .eval_port_stale  (eval_port_stale),
        .eval_dom_stale   (eval_dom_stale),
        .eval_is_announce (eval_is_announce),
        .eval_is_signaling(eval_is_signaling),
        .eval_own         (eval_own),
        .eval_steps_bad   (eval_steps_bad),
        .eval_loop        (eval_loop),
        .eval_record      (eval_record),
        .eval_gptp_cap    (eval_gptp_cap),
        .eval_msg_int     (eval_msg_int),
        .eval_timeout     (eval_timeout),
        .eval_sig_timeout (eval_sig_timeout)
    );

    // Read the visited entry
    always @(*) begin
        slot_dom          = eval_valid ? eval_dom : scan_dom_reg;
        slot_port         = eval_valid ? eval_port : scan_port_reg;
        slot              = {{PW{1'b0}}, slot_dom} * NP_SLOT + {{DMW{1'b0}}, slot_port};
        slot_role         = `ATW_ROLE_DISABLED;
        slot_stored       = 1'b0;
        slot_rx_deadline  = 32'd0;
        slot_rx_armed     = 1'b0;
        slot_rx_expired   = 1'b0;
        slot_sig_deadline = 32'd0;
        slot_gptp         = 1'b0;
        slot_one_step     = 1'b0;
        for (e = 0; e < NE; e = e + 1) begin
            if (slot == e[SLOT_W-1:0]) begin
                slot_role         = role[e*RW+:RW];
                slot_stored       = stored[e];
                slot_rx_deadline  = rx_deadline_reg[e*32+:32];
                slot_rx_armed     = rx_armed_reg[e];
                slot_rx_expired   = rx_expired_reg[e];
                slot_sig_deadline = sig_deadline_reg[e*32+:32];
                slot_gptp         = nbr_gptp[e];
                slot_one_step     = nbr_one_step[e];
            end
        end
    end

    // Read the domain under the scanner
    always @(*) begin
        scan_auto        = 1'b0;
        scan_ann_timeout = 32'd0;
        scan_sig_timeout = 32'd0;
        scan_gm_valid    = 1'b0;
        scan_gm_port     = {PW{1'b0}};
        scan_age         = 1'b0;
        scan_held        = 1'b0;
        scan_trace_port  = {PW{1'b0}};
        scan_trace_slot  = {SW{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            if (scan_dom_reg == d[DMW-1:0]) begin
                scan_auto        = cfg_auto[d];
                scan_ann_timeout = cfg_ann_timeout[d*32+:32];
                scan_sig_timeout = cfg_sig_timeout[d*32+:32];
                scan_gm_valid    = gm_valid[d];
                scan_gm_port     = gm_port[d*PW+:PW];
                scan_age         = age_reg[d];
                scan_held        = trace_held[d];
                scan_trace_port  = trace_port[d*PW+:PW];
                scan_trace_slot  = trace_slot[d*SW+:SW];
            end
        end
    end

    // Receive state update
    always @(*) begin
        rx_deadline_next    = rx_deadline_reg;
        rx_armed_next       = rx_armed_reg;
        rx_expired_next     = rx_expired_reg;
        sig_deadline_next   = sig_deadline_reg;
        nbr_gptp_next       = nbr_gptp;
        nbr_one_step_next   = nbr_one_step;
        gm_valid_next       = gm_valid;
        gm_port_next        = gm_port;
        gm_priority1_next   = gm_priority1;
        gm_priority2_next   = gm_priority2;
        gm_quality_next     = gm_quality;
        gm_id_next          = gm_id;
        gm_steps_next       = gm_steps;
        gm_time_source_next = gm_time_source;
        gm_utc_offset_next  = gm_utc_offset;
        gm_flags_next       = gm_flags;
        trace_held_next     = trace_held;
        trace_port_next     = trace_port;
        trace_slot_next     = trace_slot;
        trace_len_next      = trace_len;
        trace_none_next     = trace_none;
        age_next            = age_reg;
        scan_dom_next       = scan_dom_reg;
        scan_port_next      = scan_port_reg;
        tr_valid_next       = 1'b0;
        tr_port_next        = tr_port;
        tr_slot_next        = tr_slot;
        tr_dom_next         = tr_dom;
        tr_commit_next      = 1'b0;
        count_inc_next      = {ND * 8{1'b0}};
        ann_timeout_next    = 1'b0;
        clear_valid         = 1'b0;
        clear_entry         = 8'd0;
        scan_drop           = 1'b0;
        rx_deadline_new     = slot_rx_deadline;
        rx_armed_new        = slot_rx_armed;
        rx_expired_new      = slot_rx_expired;
        sig_deadline_new    = slot_sig_deadline;
        gptp_new            = slot_gptp;
        one_step_new        = slot_one_step;

        // One subtractor and one adder per timeout serve both the descriptor and the scanner
        scan_rx_left        = slot_rx_deadline - now;
        scan_sig_left       = slot_sig_deadline - now;
        rx_restart          = now + (eval_valid ? eval_timeout : scan_ann_timeout);
        sig_restart         = now + (eval_valid ? eval_sig_timeout : scan_sig_timeout);

        if (eval_valid) begin
            // Count receipt and discards
            for (d = 0; d < ND; d = d + 1) begin
                if ((eval_dom == d[DMW-1:0]) && !eval_port_stale && !eval_dom_stale) begin
                    count_inc_next[d*8+C_RX_ANNOUNCE] = eval_is_announce;
                    count_inc_next[d*8+C_DISCARD_OWN] = eval_is_announce && eval_own;
                    count_inc_next[d*8+C_DISCARD_STEPS] = eval_is_announce && !eval_own && eval_steps_bad;
                    count_inc_next[d*8+C_DISCARD_LOOP] = eval_is_announce && !eval_own &&
                                                         !eval_steps_bad && eval_loop;
                    count_inc_next[d*8+C_RX_SIGNALING] = eval_is_signaling;
                end
            end

            // Commit or release the received trace
            if (eval_is_announce && eval_body[`ATW_B_TR_VALID] && !eval_port_stale) begin
                tr_valid_next  = 1'b1;
                tr_port_next   = eval_port;
                tr_slot_next   = eval_body[`ATW_B_TR_SLOT];
                tr_dom_next    = eval_dom;
                tr_commit_next = eval_record;
            end

            // Restart the receipt timeout of a ranked vector
            if (store_valid || eval_record) begin
                rx_deadline_new = rx_restart;
                rx_armed_new    = 1'b1;
                rx_expired_new  = 1'b0;
            end

            // Learn the neighbour capabilities
            if (eval_gptp_cap) begin
                gptp_new         = 1'b1;
                sig_deadline_new = sig_restart;
            end
            if (eval_msg_int) begin
                one_step_new = eval_sig_flags[`ATW_MIR_ONE_STEP_RX];
            end

            // Record the grandmaster data of a qualified Announce on a slave port
            for (d = 0; d < ND; d = d + 1) begin
                if (eval_record && (eval_dom == d[DMW-1:0])) begin
                    // Drop the old commit when the new Announce brings no slot
                    if (!eval_body[`ATW_B_TR_VALID] && trace_held[d]) begin
                        tr_valid_next  = 1'b1;
                        tr_port_next   = trace_port[d*PW+:PW];
                        tr_slot_next   = trace_slot[d*SW+:SW];
                        tr_dom_next    = d[DMW-1:0];
                        tr_commit_next = 1'b0;
                    end
                    gm_valid_next[d] = 1'b1;
                    gm_port_next[d*PW+:PW] = eval_port;
                    gm_priority1_next[d*8+:8] = eval_body[`ATW_B_PRIO1];
                    gm_priority2_next[d*8+:8] = eval_body[`ATW_B_PRIO2];
                    gm_quality_next[d*32+:32] = eval_body[`ATW_B_QUALITY];
                    gm_id_next[d*64+:64] = eval_body[`ATW_B_GM_ID];
                    gm_steps_next[d*16+:16] = eval_body[`ATW_B_STEPS];
                    gm_time_source_next[d*8+:8] = eval_body[`ATW_B_TIME_SOURCE];
                    gm_utc_offset_next[d*16+:16] = eval_body[`ATW_B_UTC_OFFSET];
                    gm_flags_next[d*8+:8] = eval_flags;
                    trace_held_next[d] = eval_body[`ATW_B_TR_VALID];
                    trace_port_next[d*PW+:PW] = eval_port;
                    trace_slot_next[d*SW+:SW] = eval_body[`ATW_B_TR_SLOT];
                    trace_len_next[d*7+:7] = eval_body[`ATW_B_TR_LEN];
                    // A trace that was not stored cannot be relayed, so the relay sends none
                    trace_none_next[d] = eval_body[`ATW_B_TR_OVERFLOW] ||
                                         (!eval_body[`ATW_B_TR_VALID] &&
                                          (eval_body[`ATW_B_TR_LEN] != 7'd0));
                    age_next[d] = 1'b0;
                end
            end
        end else begin
            // Advance the scanner
            if (scan_port_reg == LAST_PORT) begin
                scan_port_next = {PW{1'b0}};
                scan_dom_next  = (scan_dom_reg == LAST_DOM) ? {DMW{1'b0}} : scan_dom_reg + 1'b1;
            end else begin
                scan_port_next = scan_port_reg + 1'b1;
            end

            // Age the domain at its first port
            if ((scan_port_reg == {PW{1'b0}}) && scan_age) begin
                scan_drop = 1'b1;
            end

            // Age the information of a port that is no longer slave
            if ((slot_role != `ATW_ROLE_SLAVE) && scan_gm_valid && (scan_gm_port == scan_port_reg)) begin
                scan_drop = 1'b1;
            end

            // Run the Announce receipt timeout on slave ports, or with AUTO on ranked vectors
            if (scan_auto ? !slot_stored : (slot_role != `ATW_ROLE_SLAVE)) begin
                rx_armed_new   = 1'b0;
                rx_expired_new = 1'b0;
            end else if (!scan_auto && !slot_rx_armed && !slot_rx_expired) begin
                rx_armed_new    = 1'b1;
                rx_deadline_new = rx_restart;
            end else if (slot_rx_armed && (scan_rx_left > scan_ann_timeout) && !scan_rx_left[31]) begin
                rx_deadline_new = rx_restart;
            end else if (slot_rx_armed && (scan_rx_left[31] || (scan_rx_left == 32'd0))) begin
                rx_armed_new     = 1'b0;
                rx_expired_new   = 1'b1;
                ann_timeout_next = 1'b1;
                clear_valid      = 1'b1;
                clear_entry      = {{(8 - SLOT_W) {1'b0}}, slot};
                if (scan_gm_valid && (scan_gm_port == scan_port_reg)) begin
                    scan_drop = 1'b1;
                end
            end

            // Run the gPTP-capable receipt timeout
            if (slot_gptp && (scan_sig_left > scan_sig_timeout) && !scan_sig_left[31]) begin
                sig_deadline_new = sig_restart;
            end else if (slot_gptp && (scan_sig_left[31] || (scan_sig_left == 32'd0))) begin
                gptp_new     = 1'b0;
                one_step_new = 1'b0;
            end

            // Age the domain information and release its committed trace
            if (scan_drop && scan_held) begin
                tr_valid_next  = 1'b1;
                tr_port_next   = scan_trace_port;
                tr_slot_next   = scan_trace_slot;
                tr_dom_next    = scan_dom_reg;
                tr_commit_next = 1'b0;
            end
            for (d = 0; d < ND; d = d + 1) begin
                if (scan_dom_reg == d[DMW-1:0]) begin
                    count_inc_next[d*8+C_ANN_TIMEOUT] = ann_timeout_next;
                    if ((scan_port_reg == {PW{1'b0}}) && scan_age) begin
                        age_next[d] = 1'b0;
                    end
                    if (scan_drop) begin
                        gm_valid_next[d]   = 1'b0;
                        trace_held_next[d] = 1'b0;
                    end
                end
            end
        end

        // Write the visited entry back
        for (e = 0; e < NE; e = e + 1) begin
            if (slot == e[SLOT_W-1:0]) begin
                rx_deadline_next[e*32+:32]  = rx_deadline_new;
                rx_armed_next[e]            = rx_armed_new;
                rx_expired_next[e]          = rx_expired_new;
                sig_deadline_next[e*32+:32] = sig_deadline_new;
                nbr_gptp_next[e]            = gptp_new;
                nbr_one_step_next[e]        = one_step_new;
            end
        end

        // Age a domain on loss of Sync and on domain reset
        for (d = 0; d < ND; d = d + 1) begin
            if ((sync_loss[d] && !sync_loss_prev_reg[d]) ||
                (dom_rst[d] && (gm_valid[d] || trace_held[d]))) begin
                age_next[d] = 1'b1;
            end
            // Clear what a domain reset drops. The receipt timeouts stop here and not
            // at the next visit of the scanner, which a short reset can miss.
            if (dom_rst[d]) begin
                gm_valid_next[d] = 1'b0;
                for (p = 0; p < NP; p = p + 1) begin
                    nbr_gptp_next[d*NP+p]     = 1'b0;
                    nbr_one_step_next[d*NP+p] = 1'b0;
                    rx_armed_next[d*NP+p]     = 1'b0;
                    rx_expired_next[d*NP+p]   = 1'b0;
                end
            end
        end

        // Port reset drops the information learnt there, the store has already freed the trace
        for (p = 0; p < NP; p = p + 1) begin
            if (port_rst[p]) begin
                for (d = 0; d < ND; d = d + 1) begin
                    nbr_gptp_next[d*NP+p]     = 1'b0;
                    nbr_one_step_next[d*NP+p] = 1'b0;
                    rx_armed_next[d*NP+p]     = 1'b0;
                    rx_expired_next[d*NP+p]   = 1'b0;
                    if (gm_port[d*PW+:PW] == p[PW-1:0]) begin
                        gm_valid_next[d] = 1'b0;
                    end
                    if (trace_port_next[d*PW+:PW] == p[PW-1:0]) begin
                        trace_held_next[d] = 1'b0;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_dom_reg       <= {DMW{1'b0}};
            scan_port_reg      <= {PW{1'b0}};
            rx_deadline_reg    <= {NE * 32{1'b0}};
            rx_armed_reg       <= {NE{1'b0}};
            rx_expired_reg     <= {NE{1'b0}};
            sig_deadline_reg   <= {NE * 32{1'b0}};
            nbr_gptp           <= {NE{1'b0}};
            nbr_one_step       <= {NE{1'b0}};
            gm_valid           <= {ND{1'b0}};
            gm_port            <= {ND * PW{1'b0}};
            gm_priority1       <= {ND * 8{1'b0}};
            gm_priority2       <= {ND * 8{1'b0}};
            gm_quality         <= {ND * 32{1'b0}};
            gm_id              <= {ND * 64{1'b0}};
            gm_steps           <= {ND * 16{1'b0}};
            gm_time_source     <= {ND * 8{1'b0}};
            gm_utc_offset      <= {ND * 16{1'b0}};
            gm_flags           <= {ND * 8{1'b0}};
            trace_held         <= {ND{1'b0}};
            trace_port         <= {ND * PW{1'b0}};
            trace_slot         <= {ND * SW{1'b0}};
            trace_len          <= {ND * 7{1'b0}};
            trace_none         <= {ND{1'b0}};
            age_reg            <= {ND{1'b0}};
            sync_loss_prev_reg <= {ND{1'b0}};
            tr_valid           <= 1'b0;
            tr_port            <= {PW{1'b0}};
            tr_slot            <= {SW{1'b0}};
            tr_dom             <= {DMW{1'b0}};
            tr_commit          <= 1'b0;
            count_inc          <= {ND * 8{1'b0}};
            ann_timeout_event  <= 1'b0;
        end else begin
            scan_dom_reg       <= scan_dom_next;
            scan_port_reg      <= scan_port_next;
            rx_deadline_reg    <= rx_deadline_next;
            rx_armed_reg       <= rx_armed_next;
            rx_expired_reg     <= rx_expired_next;
            sig_deadline_reg   <= sig_deadline_next;
            nbr_gptp           <= nbr_gptp_next;
            nbr_one_step       <= nbr_one_step_next;
            gm_valid           <= gm_valid_next;
            gm_port            <= gm_port_next;
            gm_priority1       <= gm_priority1_next;
            gm_priority2       <= gm_priority2_next;
            gm_quality         <= gm_quality_next;
            gm_id              <= gm_id_next;
            gm_steps           <= gm_steps_next;
            gm_time_source     <= gm_time_source_next;
            gm_utc_offset      <= gm_utc_offset_next;
            gm_flags           <= gm_flags_next;
            trace_held         <= trace_held_next;
            trace_port         <= trace_port_next;
            trace_slot         <= trace_slot_next;
            trace_len          <= trace_len_next;
            trace_none         <= trace_none_next;
            age_reg            <= age_next;
            sync_loss_prev_reg <= sync_loss;
            tr_valid           <= tr_valid_next;
            tr_port            <= tr_port_next;
            tr_slot            <= tr_slot_next;
            tr_dom             <= tr_dom_next;
            tr_commit          <= tr_commit_next;
            count_inc          <= count_inc_next;
            ann_timeout_event  <= ann_timeout_next;
        end
    end

endmodule
