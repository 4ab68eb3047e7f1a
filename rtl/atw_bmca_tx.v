// BMCA Announce and Signaling transmit

`include "atw_defs.vh"

module atw_bmca_tx #(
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
    input wire [ NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [ NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [ NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,
    input wire [   NUM_DOMAINS-1:0] cfg_sig_enable,
    input wire [ NUM_DOMAINS*8-1:0] cfg_priority1,
    input wire [ NUM_DOMAINS*8-1:0] cfg_priority2,
    input wire [NUM_DOMAINS*32-1:0] cfg_quality,
    input wire [NUM_DOMAINS*32-1:0] cfg_ann_interval,
    input wire [ NUM_DOMAINS*8-1:0] cfg_ann_log_interval,
    input wire [NUM_DOMAINS*32-1:0] cfg_time_source,
    input wire [NUM_DOMAINS*32-1:0] cfg_sig_interval,
    input wire [ NUM_DOMAINS*8-1:0] cfg_sig_log_interval,
    input wire [     NUM_PORTS-1:0] one_step_rx_cfg,

    // Roles in force and the recorded information
    input wire [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input wire [                      NUM_DOMAINS-1:0] is_gm,
    input wire [                      NUM_DOMAINS-1:0] gm_valid,
    input wire [                    NUM_DOMAINS*8-1:0] gm_priority1,
    input wire [                    NUM_DOMAINS*8-1:0] gm_priority2,
    input wire [                   NUM_DOMAINS*32-1:0] gm_quality,
    input wire [                   NUM_DOMAINS*64-1:0] gm_id,
    input wire [                   NUM_DOMAINS*16-1:0] gm_steps,
    input wire [                    NUM_DOMAINS*8-1:0] gm_time_source,
    input wire [                   NUM_DOMAINS*16-1:0] gm_utc_offset,
    input wire [                    NUM_DOMAINS*8-1:0] gm_flags,
    input wire [                      NUM_DOMAINS-1:0] trace_held,
    input wire [          NUM_DOMAINS*`ATW_PORT_W-1:0] trace_port,
    input wire [    NUM_DOMAINS*`ATW_TRACE_SLOT_W-1:0] trace_slot,
    input wire [                    NUM_DOMAINS*7-1:0] trace_len,
    input wire [                      NUM_DOMAINS-1:0] trace_none,

    // TX requests per port
    output reg  [             NUM_PORTS-1:0] ann_valid,
    output reg  [NUM_PORTS*`ATW_TXREQ_W-1:0] ann_data,
    input  wire [             NUM_PORTS-1:0] ann_ready,
    output reg  [             NUM_PORTS-1:0] sig_valid,
    output reg  [NUM_PORTS*`ATW_TXREQ_W-1:0] sig_data,
    input  wire [             NUM_PORTS-1:0] sig_ready,

    // Bodies to the ports
    output wire                   body_valid,
    output wire [`ATW_PORT_W-1:0] body_port,
    output wire [ `ATW_BWR_W-1:0] body_data,
    input  wire                   body_ready,

    output reg [NUM_DOMAINS*8-1:0] count_inc
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NE = ND * NP;
    localparam PW = `ATW_PORT_W;
    localparam DMW = `ATW_DOM_W;
    localparam EW = `ATW_EPOCH_W;
    localparam QW = `ATW_TXREQ_W;
    localparam RW = `ATW_ROLE_W;
    localparam BW = `ATW_BODY_W;
    localparam integer LAST_PORT_INDEX = NP - 1;
    localparam integer LAST_DOM_INDEX = ND - 1;
    localparam [PW-1:0] LAST_PORT = LAST_PORT_INDEX[PW-1:0];
    localparam [DMW-1:0] LAST_DOM = LAST_DOM_INDEX[DMW-1:0];
    localparam SLOT_W = DMW + PW;
    localparam ENTRY_W = (NE > 1) ? $clog2(NE) : 1;
    localparam [SLOT_W-1:0] NP_SLOT = NP[SLOT_W-1:0];

    // Counter indices
    localparam C_TX_ANNOUNCE = 5;
    localparam C_TX_SIGNALING = 7;

    // Signaling goes to every port, so the target is all ones
    localparam [`ATW_PORTID_W-1:0] TARGET_ALL = {`ATW_PORTID_W{1'b1}};
    localparam [7:0] LOG_INT_SIGNALING = 8'h7F;
    localparam [23:0] SUBTYPE_GPTP_CAP = `ATW_ORG_SUB_GPTP_CAP;
    localparam [23:0] SUBTYPE_MSG_INT = `ATW_ORG_SUB_MSG_INT;

    localparam [`ATW_ENG_W-1:0] ENGINE = `ATW_ENG_BMCA;
    localparam [2:0] LINE_ANNOUNCE = `ATW_TXQ_ANNOUNCE;
    localparam [2:0] LINE_SIGNALING = `ATW_TXQ_SIGNALING;

    // The interval request asks for no change of any interval
    localparam [7:0] INTERVAL_KEEP = 8'h80;

    integer                         d;
    integer                         p;

    // Scanner over domain and port
    reg     [              DMW-1:0] scan_dom_reg;
    reg     [              DMW-1:0] scan_dom_next;
    reg     [               PW-1:0] scan_port_reg;
    reg     [               PW-1:0] scan_port_next;
    reg     [                 31:0] scan_ann_left;
    reg     [                 31:0] scan_sig_left;
    reg     [                 31:0] scan_ann_deadline;
    reg     [                 31:0] scan_sig_deadline;
    reg     [                 31:0] scan_ann_interval;
    reg     [                 31:0] scan_sig_interval;
    reg     [                 31:0] ann_restart;
    reg     [                 31:0] sig_restart;
    reg                             ann_due;
    reg                             sig_due;
    reg     [                 15:0] scan_steps;
    reg     [                  7:0] scan_mir_flags;
    reg     [               QW-1:0] request;
    reg     [               QW-1:0] ann_request;
    reg     [               QW-1:0] sig_request;
    reg     [               BW-1:0] ann_body;
    reg     [               BW-1:0] sig_body;
    reg     [              DMW-1:0] scan_d;
    reg     [               PW-1:0] scan_p;
    reg     [          ENTRY_W-1:0] scan_e;
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [           SLOT_W-1:0] scan_slot;
    reg     [               NP-1:0] scan_bits;
    reg     [               NP-1:0] ann_busy_bits;
    reg     [               NP-1:0] sig_busy_bits;
    reg     [               ND-1:0] scan_gm;
    reg     [               ND-1:0] scan_gm_valid;
    reg     [               ND-1:0] scan_none;
    reg     [               ND-1:0] scan_held;
    /* verilator lint_on UNUSEDSIGNAL */
    reg                             ann_take;
    reg                             ann_post;
    reg                             sig_post;
    reg                             trace_valid;
    reg                             trace_overflow;
    reg     [               PW-1:0] trace_at;
    reg     [`ATW_TRACE_SLOT_W-1:0] trace_in;
    reg     [                  6:0] trace_count;
    wire                            stage_busy;

    // Intervals per domain
    reg     [            ND*32-1:0] ann_deadline_reg;
    reg     [            ND*32-1:0] ann_deadline_next;
    reg     [            ND*32-1:0] sig_deadline_reg;
    reg     [            ND*32-1:0] sig_deadline_next;

    // Work per domain and port
    reg     [            NE*16-1:0] ann_seq_reg;
    reg     [            NE*16-1:0] ann_seq_next;
    reg     [            NE*16-1:0] sig_seq_reg;
    reg     [            NE*16-1:0] sig_seq_next;
    reg     [               NE-1:0] ann_pending_reg;
    reg     [               NE-1:0] ann_pending_next;
    reg     [               NE-1:0] sig_pending_reg;
    reg     [               NE-1:0] sig_pending_next;
    reg     [               NE-1:0] mir_pending_reg;
    reg     [               NE-1:0] mir_pending_next;
    reg     [               NP-1:0] one_step_prev_reg;

    reg     [               NP-1:0] ann_valid_next;
    reg     [            NP*QW-1:0] ann_data_next;
    reg     [               NP-1:0] sig_valid_next;
    reg     [            NP*QW-1:0] sig_data_next;
    reg     [             ND*8-1:0] count_inc_next;

    // Read the intervals of the scanned domain
    always @(*) begin
        scan_ann_deadline = ann_deadline_reg[0+:32];
        scan_sig_deadline = sig_deadline_reg[0+:32];
        scan_ann_interval = cfg_ann_interval[0+:32];
        scan_sig_interval = cfg_sig_interval[0+:32];
        for (d = 1; d < ND; d = d + 1) begin
            if (scan_dom_reg == d[DMW-1:0]) begin
                scan_ann_deadline = ann_deadline_reg[d*32+:32];
                scan_sig_deadline = sig_deadline_reg[d*32+:32];
                scan_ann_interval = cfg_ann_interval[d*32+:32];
                scan_sig_interval = cfg_sig_interval[d*32+:32];
            end
        end
    end

    // Scanned domain and port
    always @(*) begin
        scan_d = scan_dom_reg;
        scan_p = scan_port_reg;
        scan_slot = {{PW{1'b0}}, scan_d} * NP_SLOT + {{DMW{1'b0}}, scan_p};
        scan_e = scan_slot[ENTRY_W-1:0];
        scan_bits = one_step_rx_cfg >> scan_p;
        ann_busy_bits = ann_valid >> scan_p;
        sig_busy_bits = sig_valid >> scan_p;
        scan_gm = is_gm >> scan_d;
        scan_gm_valid = gm_valid >> scan_d;
        scan_none = trace_none >> scan_d;
        scan_held = trace_held >> scan_d;
        scan_steps = (gm_steps[scan_d*16+:16] == 16'hFFFF) ? 16'hFFFF : gm_steps[scan_d*16+:16] + 16'd1;
        scan_mir_flags = 8'd0;
        scan_mir_flags[`ATW_MIR_COMPUTE_NRR] = 1'b1;
        scan_mir_flags[`ATW_MIR_COMPUTE_MLD] = 1'b1;
        scan_mir_flags[`ATW_MIR_ONE_STEP_RX] = scan_bits[0];

        // An Announce goes first, a Signaling waits while the body writer is busy
        ann_take = ann_pending_reg[scan_e] && !ann_busy_bits[0] && !stage_busy;
        ann_post = ann_take && (role[scan_e*RW+:RW] == `ATW_ROLE_MASTER) && (scan_gm[0] || scan_gm_valid[0]);
        sig_post = (sig_pending_reg[scan_e] || mir_pending_reg[scan_e]) && !sig_busy_bits[0] &&
                   !stage_busy && !ann_post;

        // Announce body, the pathTrace reference goes in the request
        ann_body = {BW{1'b0}};
        trace_valid = 1'b1;
        trace_overflow = 1'b0;
        trace_at = {PW{1'b0}};
        trace_in = {`ATW_TRACE_SLOT_W{1'b0}};
        trace_count = 7'd0;
        if (scan_gm[0]) begin
            ann_body[`ATW_B_UTC_OFFSET]  = cfg_time_source[scan_d*32+:16];
            ann_body[`ATW_B_TIME_SOURCE] = cfg_time_source[scan_d*32+16+:8];
            ann_body[`ATW_B_PRIO1]       = cfg_priority1[scan_d*8+:8];
            ann_body[`ATW_B_PRIO2]       = cfg_priority2[scan_d*8+:8];
            ann_body[`ATW_B_QUALITY]     = cfg_quality[scan_d*32+:32];
            ann_body[`ATW_B_GM_ID]       = cfg_clock_id;
        end else begin
            ann_body[`ATW_B_UTC_OFFSET]  = gm_utc_offset[scan_d*16+:16];
            ann_body[`ATW_B_TIME_SOURCE] = gm_time_source[scan_d*8+:8];
            ann_body[`ATW_B_PRIO1]       = gm_priority1[scan_d*8+:8];
            ann_body[`ATW_B_PRIO2]       = gm_priority2[scan_d*8+:8];
            ann_body[`ATW_B_QUALITY]     = gm_quality[scan_d*32+:32];
            ann_body[`ATW_B_GM_ID]       = gm_id[scan_d*64+:64];
            ann_body[`ATW_B_STEPS]       = scan_steps;
            // An empty received trace is relayed as the own clockIdentity only
            trace_valid                  = !scan_none[0];
            trace_overflow               = scan_none[0];
            trace_at                     = trace_port[scan_d*PW+:PW];
            trace_in                     = trace_slot[scan_d*`ATW_TRACE_SLOT_W+:`ATW_TRACE_SLOT_W];
            trace_count                  = scan_held[0] ? trace_len[scan_d*7+:7] : 7'd0;
        end
        ann_body[`ATW_B_TR_LEN]    = trace_count;

        // Signaling body, a gPTP-capable TLV before an interval request
        sig_body                   = {BW{1'b0}};
        sig_body[`ATW_B_TARGET_ID] = TARGET_ALL;
        if (sig_pending_reg[scan_e]) begin
            sig_body[`ATW_B_SIG_SUBTYPE] = SUBTYPE_GPTP_CAP[7:0];
            sig_body[`ATW_B_SIG_INT0]    = cfg_sig_log_interval[scan_d*8+:8];
        end else begin
            sig_body[`ATW_B_SIG_SUBTYPE] = SUBTYPE_MSG_INT[7:0];
            sig_body[`ATW_B_SIG_INT0]    = INTERVAL_KEEP;
            sig_body[`ATW_B_SIG_INT1]    = INTERVAL_KEEP;
            sig_body[`ATW_B_SIG_INT2]    = INTERVAL_KEEP;
            sig_body[`ATW_B_SIG_FLAGS]   = scan_mir_flags;
        end

        // Request fields of either message
        request = {QW{1'b0}};
        request[`ATW_Q_DOM] = scan_d;
        request[`ATW_Q_DOMAIN_NUM] = cfg_dom_number[scan_d*8+:8];
        request[`ATW_Q_MAJOR_SDO] = cfg_dom_major_sdo[scan_d*4+:4];
        request[`ATW_Q_MINOR_SDO] = cfg_dom_minor_sdo[scan_d*8+:8];
        request[`ATW_Q_PORT_EPOCH] = port_epoch[scan_p*EW+:EW];
        request[`ATW_Q_DOM_EPOCH] = dom_epoch[scan_d*EW+:EW];
        request[`ATW_Q_HAS_BODY] = 1'b1;

        ann_request = request;
        ann_request[`ATW_Q_HANDLE] = {4'd0, scan_d, `ATW_MSG_ANNOUNCE, ENGINE};
        ann_request[`ATW_Q_TYPE] = `ATW_MSG_ANNOUNCE;
        ann_request[`ATW_Q_SEQ] = ann_seq_reg[scan_e*16+:16];
        // The relay passes flags octet 1 on, synchronizationUncertain included
        ann_request[`ATW_Q_FLAGS] = {
            8'd0, scan_gm[0] ? cfg_time_source[scan_d*32+24+:8] : gm_flags[scan_d*8+:8]
        };
        ann_request[`ATW_Q_LOG_INT] = cfg_ann_log_interval[scan_d*8+:8];
        ann_request[`ATW_Q_TR_LEN] = trace_count;
        ann_request[`ATW_Q_TR_SLOT] = trace_in;
        ann_request[`ATW_Q_TR_PORT] = trace_at;
        ann_request[`ATW_Q_TR_VALID] = trace_valid;
        ann_request[`ATW_Q_TR_OVERFLOW] = trace_overflow;

        sig_request = request;
        sig_request[`ATW_Q_HANDLE] = {4'd0, scan_d, `ATW_MSG_SIGNALING, ENGINE};
        sig_request[`ATW_Q_TYPE] = `ATW_MSG_SIGNALING;
        sig_request[`ATW_Q_SEQ] = sig_seq_reg[scan_e*16+:16];
        sig_request[`ATW_Q_LOG_INT] = LOG_INT_SIGNALING;
    end

    always @(*) begin
        ann_deadline_next = ann_deadline_reg;
        sig_deadline_next = sig_deadline_reg;
        ann_seq_next      = ann_seq_reg;
        sig_seq_next      = sig_seq_reg;
        ann_pending_next  = ann_pending_reg;
        sig_pending_next  = sig_pending_reg;
        mir_pending_next  = mir_pending_reg;
        scan_dom_next     = scan_dom_reg;
        scan_port_next    = scan_port_reg;
        ann_valid_next    = ann_valid & ~ann_ready;
        ann_data_next     = ann_data;
        sig_valid_next    = sig_valid & ~sig_ready;
        sig_data_next     = sig_data;
        count_inc_next    = {ND * 8{1'b0}};

        // Advance the scanner
        if (scan_port_reg == LAST_PORT) begin
            scan_port_next = {PW{1'b0}};
            scan_dom_next  = (scan_dom_reg == LAST_DOM) ? {DMW{1'b0}} : scan_dom_reg + 1'b1;
        end else begin
            scan_port_next = scan_port_reg + 1'b1;
        end

        // Start the Announce and Signaling intervals of the domain at its first port
        scan_ann_left = scan_ann_deadline - now;
        scan_sig_left = scan_sig_deadline - now;
        ann_restart   = now + scan_ann_interval;
        sig_restart   = now + scan_sig_interval;
        ann_due       = 1'b0;
        sig_due       = 1'b0;
        if (scan_port_reg == {PW{1'b0}}) begin
            // Restart a wait that is longer than its register, so a lowered interval acts at once
            if (scan_ann_left[31] || (scan_ann_left == 32'd0)) begin
                ann_due = 1'b1;
            end
            if (scan_sig_left[31] || (scan_sig_left == 32'd0)) begin
                sig_due = 1'b1;
            end
            for (d = 0; d < ND; d = d + 1) begin
                if (scan_dom_reg == d[DMW-1:0]) begin
                    if (ann_due || (scan_ann_left > scan_ann_interval)) begin
                        ann_deadline_next[d*32+:32] = ann_restart;
                    end
                    if (sig_due || (scan_sig_left > scan_sig_interval)) begin
                        sig_deadline_next[d*32+:32] = sig_restart;
                    end
                    for (p = 0; p < NP; p = p + 1) begin
                        if (ann_due && (role[(d*NP+p)*RW+:RW] == `ATW_ROLE_MASTER)) begin
                            ann_pending_next[d*NP+p] = 1'b1;
                        end
                        if (sig_due && cfg_sig_enable[d] && !port_rst[p] && !dom_rst[d]) begin
                            sig_pending_next[d*NP+p] = 1'b1;
                            mir_pending_next[d*NP+p] = 1'b1;
                        end
                    end
                end
            end
        end

        // Queue an Announce of the scanned domain and port
        if (ann_take) begin
            ann_pending_next[scan_e] = 1'b0;
        end
        if (ann_post) begin
            ann_seq_next[scan_e*16+:16]            = ann_seq_reg[scan_e*16+:16] + 16'd1;
            count_inc_next[scan_d*8+C_TX_ANNOUNCE] = 1'b1;
        end

        // Queue a gPTP-capable TLV, then an interval request
        if (sig_post) begin
            if (sig_pending_reg[scan_e]) begin
                sig_pending_next[scan_e] = 1'b0;
            end else begin
                mir_pending_next[scan_e] = 1'b0;
            end
            sig_seq_next[scan_e*16+:16]             = sig_seq_reg[scan_e*16+:16] + 16'd1;
            count_inc_next[scan_d*8+C_TX_SIGNALING] = 1'b1;
        end

        for (p = 0; p < NP; p = p + 1) begin
            if (scan_p == p[PW-1:0] && ann_post) begin
                ann_valid_next[p]       = 1'b1;
                ann_data_next[p*QW+:QW] = ann_request;
            end
            if (scan_p == p[PW-1:0] && sig_post) begin
                sig_valid_next[p]       = 1'b1;
                sig_data_next[p*QW+:QW] = sig_request;
            end
        end

        // Tell the neighbour at once when the one-step receive setting changes
        for (p = 0; p < NP; p = p + 1) begin
            if (one_step_rx_cfg[p] != one_step_prev_reg[p]) begin
                for (d = 0; d < ND; d = d + 1) begin
                    if (cfg_sig_enable[d] && !port_rst[p] && !dom_rst[d]) begin
                        mir_pending_next[d*NP+p] = 1'b1;
                    end
                end
            end
        end

        // Domain reset stops the work of the domain
        for (d = 0; d < ND; d = d + 1) begin
            if (dom_rst[d]) begin
                for (p = 0; p < NP; p = p + 1) begin
                    ann_pending_next[d*NP+p] = 1'b0;
                    sig_pending_next[d*NP+p] = 1'b0;
                    mir_pending_next[d*NP+p] = 1'b0;
                end
            end
        end

        // Port reset withdraws the requests of the port
        for (p = 0; p < NP; p = p + 1) begin
            if (port_rst[p]) begin
                ann_valid_next[p] = 1'b0;
                sig_valid_next[p] = 1'b0;
                for (d = 0; d < ND; d = d + 1) begin
                    ann_pending_next[d*NP+p] = 1'b0;
                    sig_pending_next[d*NP+p] = 1'b0;
                    mir_pending_next[d*NP+p] = 1'b0;
                end
            end
        end
    end

    // Copy the body of the posted message into the port's body slot
    atw_tx_stage #(
        .NUM_PORTS   (NP),
        .PORT_INDEX_W(PW)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .load           (ann_post || sig_post),
        .load_port      (scan_p),
        .load_line      (ann_post ? LINE_ANNOUNCE : LINE_SIGNALING),
        .load_origin_now(1'b0),
        .load_body      (ann_post ? ann_body : sig_body),
        .load_corr      ({`ATW_IVL_W{1'b0}}),
        .busy           (stage_busy),
        .m_valid        (body_valid),
        .m_port         (body_port),
        .m_data         (body_data),
        .m_ready        (body_ready)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_dom_reg      <= {DMW{1'b0}};
            scan_port_reg     <= {PW{1'b0}};
            ann_deadline_reg  <= {ND * 32{1'b0}};
            sig_deadline_reg  <= {ND * 32{1'b0}};
            ann_seq_reg       <= {NE * 16{1'b0}};
            sig_seq_reg       <= {NE * 16{1'b0}};
            ann_pending_reg   <= {NE{1'b0}};
            sig_pending_reg   <= {NE{1'b0}};
            mir_pending_reg   <= {NE{1'b0}};
            one_step_prev_reg <= {NP{1'b0}};
            ann_valid         <= {NP{1'b0}};
            ann_data          <= {NP * QW{1'b0}};
            sig_valid         <= {NP{1'b0}};
            sig_data          <= {NP * QW{1'b0}};
            count_inc         <= {ND * 8{1'b0}};
        end else begin
            scan_dom_reg      <= scan_dom_next;
            scan_port_reg     <= scan_port_next;
            ann_deadline_reg  <= ann_deadline_next;
            sig_deadline_reg  <= sig_deadline_next;
            ann_seq_reg       <= ann_seq_next;
            sig_seq_reg       <= sig_seq_next;
            ann_pending_reg   <= ann_pending_next;
            sig_pending_reg   <= sig_pending_next;
            mir_pending_reg   <= mir_pending_next;
            one_step_prev_reg <= one_step_rx_cfg;
            ann_valid         <= ann_valid_next;
            ann_data          <= ann_data_next;
            sig_valid         <= sig_valid_next;
            sig_data          <= sig_data_next;
            count_inc         <= count_inc_next;
        end
    end

endmodule
