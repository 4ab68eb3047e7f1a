// Port ingress parser

`include "atw_defs.vh"

module atw_port_rx #(
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire [             `ATW_PORT_W-1:0] port_index,
    input wire                                port_rst,
    input wire [            `ATW_EPOCH_W-1:0] port_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_stepped,
    input wire [             NUM_DOMAINS-1:0] dom_rst_rise,

    input wire [ `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [  NUM_DOMAINS-1:0] cfg_dom_enable,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    // verilator lint_off UNUSEDSIGNAL
    // Any write clears a counter, the data is not looked at
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire                   s_phy_rx_valid,
    input wire [`ATW_BEAT_W-1:0] s_phy_rx_data,
    input wire                   s_phy_rx_sof,
    input wire                   s_phy_rx_eof,
    input wire                   s_phy_rx_odd,
    input wire                   s_phy_rx_err,

    output wire                   m_mac_rx_valid,
    output wire [`ATW_BEAT_W-1:0] m_mac_rx_data,
    output wire                   m_mac_rx_sof,
    output wire                   m_mac_rx_eof,
    output wire                   m_mac_rx_odd,
    output wire                   m_mac_rx_err,
    output wire [  `ATW_TS_W-1:0] m_mac_rx_ts,

    output wire                    meta_valid,
    output wire [             3:0] meta_type,
    output wire [  `ATW_DOM_W-1:0] meta_dom,
    input  wire                    ts_valid,
    input  wire [   `ATW_TS_W-1:0] ts_local,
    input  wire [   `ATW_TS_W-1:0] ts_dom,
    input  wire [`ATW_EPOCH_W-1:0] ts_step_epoch,
    input  wire [   `ATW_TS_W-1:0] sof_ts,

    output wire [`ATW_NUM_CLASSES-1:0] desc_valid,
    input  wire [`ATW_NUM_CLASSES-1:0] desc_req,
    output wire [`ATW_NUM_CLASSES-1:0] desc_grant,
    output wire [`ATW_NUM_CLASSES-1:0] desc_word_valid,
    output wire [`ATW_DESC_WORD_W-1:0] desc_word_data,
    output wire                        desc_word_last,
    output wire                        desc_word_drop,

    output wire                         tr_alloc_req,
    input  wire                         tr_alloc_grant,
    input  wire [`ATW_TRACE_SLOT_W-1:0] tr_alloc_slot,
    output wire                         tr_wr_valid,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_wr_slot,
    output wire [                  5:0] tr_wr_index,
    output wire [                 63:0] tr_wr_data,
    output wire                         tr_done_valid,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_done_slot,
    output wire                         tr_done_keep,

    output wire [`ATW_IRQ_W-1:0] irq_event
);

    localparam DW = `ATW_DESC_MAX_W;
    localparam EW = `ATW_EPOCH_W;
    localparam NC = `ATW_NUM_CLASSES;
    localparam WW = `ATW_DESC_WORD_W;
    localparam XW = `ATW_DESC_STRIDE_W;
    localparam NW = `ATW_DESC_MAX_WORDS;
    localparam DELAY = 6;
    localparam STAGE_W = 6 + `ATW_BEAT_W;

    // Port windows are 0x400 apart
    wire [15:0] window = `ATW_WIN_PORT0 + {{(6 - `ATW_PORT_W) {1'b0}}, port_index, 10'd0} + `ATW_PWIN_RX;

    // Counters, one word each from offset 0
    localparam NUM_COUNTERS = 16;
    localparam CNT_FRAMES = 0;
    localparam CNT_PTP = 1;
    localparam CNT_GOOD = 2;
    localparam CNT_FCS = 3;
    localparam CNT_TRUNCATED = 4;
    localparam CNT_VERSION = 5;
    localparam CNT_TYPE = 6;
    localparam CNT_LENGTH = 7;
    localparam CNT_DOMAIN = 8;
    localparam CNT_SDO = 9;
    localparam CNT_RESERVED = 10;
    localparam CNT_DROP_PDELAY = 11;
    localparam CNT_DROP_SYNC = 12;
    localparam CNT_DROP_ANNOUNCE = 13;
    localparam CNT_TRACE_DROP = 14;
    localparam CNT_DROP_EPOCH = 15;

    // Stream flags
    reg rx_drop_reg;
    reg mac_open_reg;

    // Delay line to MAC RX, stage 1 also feeds the parser
    reg [DELAY*STAGE_W-1:0] stage_reg;
    reg [`ATW_TS_W-1:0] mac_ts_reg;
    wire rx_keep = !rx_drop_reg || s_phy_rx_sof;
    wire [STAGE_W-1:0] phy_beat = {
        s_phy_rx_valid && rx_keep,
        s_phy_rx_sof,
        s_phy_rx_eof,
        s_phy_rx_odd,
        s_phy_rx_err,
        port_rst,
        s_phy_rx_data
    };
    wire [STAGE_W-1:0] first = stage_reg[0+:STAGE_W];
    wire [STAGE_W-1:0] fifth = stage_reg[4*STAGE_W+:STAGE_W];
    wire [STAGE_W-1:0] last = stage_reg[5*STAGE_W+:STAGE_W];
    wire first_valid = first[STAGE_W-1];
    wire first_sof = first[STAGE_W-2];
    wire first_eof = first[STAGE_W-3];
    wire first_odd = first[STAGE_W-4];
    wire first_err = first[STAGE_W-5];
    wire first_rst = first[STAGE_W-6];
    wire [`ATW_BEAT_W-1:0] first_data = first[`ATW_BEAT_W-1:0];

    // Parser results
    wire frame_open;
    wire frame_ptp;
    wire frame_udp;
    wire frame_in_reset;
    wire frame_fcs_ok;
    wire [15:0] frame_ptp_bytes;
    wire bad_version;
    wire bad_type;
    wire bad_domain;
    wire bad_sdo;
    wire bad_reserved;
    wire [15:0] msg_length;
    wire [15:0] msg_min_length;
    wire [3:0] msg_type;
    wire [15:0] msg_flags;
    wire [63:0] msg_corr;
    wire [`ATW_PORTID_W-1:0] msg_src_id;
    wire [15:0] msg_seq;
    wire [335:0] msg_body;
    wire [`ATW_DOM_W-1:0] msg_dom;
    wire trace_valid;
    wire [`ATW_TRACE_SLOT_W-1:0] trace_slot;
    wire [6:0] trace_length;
    wire trace_overflow;
    wire trace_own_id;
    wire trace_drop;
    wire trace_release;
    wire [`ATW_TRACE_SLOT_W-1:0] trace_release_slot;

    // Frame end and verdict
    reg done_reg;
    reg [`ATW_TS_W-1:0] ts_local_reg;
    reg [`ATW_TS_W-1:0] ts_dom_reg;
    reg [EW-1:0] ts_epoch_reg;
    reg [NUM_DOMAINS*EW-1:0] dom_epoch_reg;
    reg [EW-1:0] msg_dom_epoch;
    reg [`ATW_BODY_W-1:0] body;
    reg [DW-1:0] desc;
    reg [1:0] class_index;
    reg [7:0] reason;
    reg ts_wait_reg;
    reg ts_wait_next;
    reg ts_stale_reg;
    reg ts_stale_next;

    wire frame_start = first_valid && first_sof;

    // A sof inside an open frame closes that frame as a bad one
    wire abort = first_valid && first_sof && frame_open;
    wire fire = done_reg || abort;
    wire fcs_bad = abort || !frame_fcs_ok;
    wire truncated = frame_ptp_bytes < (`ATW_LEN_HEADER + 16'd4);
    wire length_bad = (msg_length > frame_ptp_bytes - 16'd4) || (msg_length < msg_min_length);

    // The headers in front of the message must end before the FCS
    wire is_ptp = frame_ptp && (frame_ptp_bytes >= 16'd4);
    wire counted = fire && is_ptp && !frame_in_reset && !port_rst;
    wire good = counted && (reason == 8'd0);
    wire queue = good && !frame_udp;
    wire [NC-1:0] class_room;
    reg own_reg;
    wire pushed = queue && class_room[class_index] && own_reg;
    wire epoch_drop;
    wire dropped = queue && !pushed;

    reg [NUM_COUNTERS-1:0] event_reg;
    reg [NUM_COUNTERS-1:0] event_next;
    reg [NUM_COUNTERS*32-1:0] count_reg;
    reg [NUM_COUNTERS*32-1:0] count_next;
    reg [31:0] count_value;
    reg [`ATW_REG_DATA_W-1:0] rdata_reg;
    reg hit_reg;
    reg done_valid_reg;
    reg [`ATW_TRACE_SLOT_W-1:0] done_slot_reg;
    reg done_keep_reg;
    reg drop_irq_reg;
    integer i;

    wire sel = reg_valid && ((reg_addr & 16'hFF00) == window);
    wire [5:0] word = reg_addr[7:2];
    wire decoded = sel && (reg_addr[1:0] == 2'b00) && (word < NUM_COUNTERS);

    wire mac_open_next = m_mac_rx_valid ? (m_mac_rx_sof || mac_open_reg) && !m_mac_rx_eof : mac_open_reg;
    wire [STAGE_W-1:0] close_beat = {mac_open_next, 5'b01010, {`ATW_BEAT_W{1'b0}}};

    // Drop PHY RX after every core reset up to the next sof or eof. The block cannot tell
    // whether a frame is open at power-up, so the drop does not depend on the PHY RX history.
    always @(posedge clk) begin
        if (!rst_n) begin
            rx_drop_reg  <= 1'b1;
            mac_open_reg <= 1'b0;
        end else begin
            mac_open_reg <= mac_open_next;
            if (s_phy_rx_valid && (s_phy_rx_sof || s_phy_rx_eof)) begin
                rx_drop_reg <= 1'b0;
            end
        end
    end

    // Shift the delay line, a core reset clears it and closes an open MAC RX frame with an
    // eof beat with err
    always @(posedge clk) begin
        if (!rst_n) begin
            stage_reg  <= {close_beat, {((DELAY - 1) * STAGE_W) {1'b0}}};
            mac_ts_reg <= {`ATW_TS_W{1'b0}};
        end else begin
            stage_reg <= {stage_reg[(DELAY-1)*STAGE_W-1:0], phy_beat};
            if (fifth[STAGE_W-1] && fifth[STAGE_W-2]) begin
                mac_ts_reg <= sof_ts;
            end
        end
    end

    assign m_mac_rx_valid = last[STAGE_W-1];
    assign m_mac_rx_sof   = last[STAGE_W-2];
    assign m_mac_rx_eof   = last[STAGE_W-3];
    assign m_mac_rx_odd   = last[STAGE_W-4];
    assign m_mac_rx_err   = last[STAGE_W-5];
    assign m_mac_rx_data  = last[`ATW_BEAT_W-1:0];
    assign m_mac_rx_ts    = mac_ts_reg;

    atw_rx_parse #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_parse (
        .clk               (clk),
        .rst_n             (rst_n),
        .port_rst          (port_rst),
        .cfg_clock_id      (cfg_clock_id),
        .cfg_dom_enable    (cfg_dom_enable),
        .cfg_dom_number    (cfg_dom_number),
        .cfg_dom_major_sdo (cfg_dom_major_sdo),
        .cfg_dom_minor_sdo (cfg_dom_minor_sdo),
        .s_valid           (first_valid),
        .s_data            (first_data),
        .s_sof             (first_sof),
        .s_eof             (first_eof),
        .s_odd             (first_odd),
        .s_err             (first_err),
        .s_rst             (first_rst),
        .frame_open        (frame_open),
        .frame_ptp         (frame_ptp),
        .frame_udp         (frame_udp),
        .frame_in_reset    (frame_in_reset),
        .frame_fcs_ok      (frame_fcs_ok),
        .frame_ptp_bytes   (frame_ptp_bytes),
        .bad_version       (bad_version),
        .bad_type          (bad_type),
        .bad_domain        (bad_domain),
        .bad_sdo           (bad_sdo),
        .bad_reserved      (bad_reserved),
        .msg_length        (msg_length),
        .msg_min_length    (msg_min_length),
        .msg_type          (msg_type),
        .msg_flags         (msg_flags),
        .msg_corr          (msg_corr),
        .msg_src_id        (msg_src_id),
        .msg_seq           (msg_seq),
        .msg_body          (msg_body),
        .msg_dom           (msg_dom),
        .meta_valid        (meta_valid),
        .meta_type         (meta_type),
        .meta_dom          (meta_dom),
        .tr_alloc_req      (tr_alloc_req),
        .tr_alloc_grant    (tr_alloc_grant),
        .tr_alloc_slot     (tr_alloc_slot),
        .tr_wr_valid       (tr_wr_valid),
        .tr_wr_slot        (tr_wr_slot),
        .tr_wr_index       (tr_wr_index),
        .tr_wr_data        (tr_wr_data),
        .trace_valid       (trace_valid),
        .trace_slot        (trace_slot),
        .trace_length      (trace_length),
        .trace_overflow    (trace_overflow),
        .trace_own_id      (trace_own_id),
        .trace_drop        (trace_drop),
        .trace_release     (trace_release),
        .trace_release_slot(trace_release_slot)
    );

    // Mark the end of each frame
    always @(posedge clk) begin
        if (!rst_n) begin
            done_reg <= 1'b0;
        end else begin
            done_reg <= first_valid && first_eof && (first_sof || frame_open);
        end
    end

    // Pair each TSU answer with its meta_valid. The answer comes a few cycles
    // after meta_valid, so the one for a frame cut by a sof can arrive after
    // the next frame has started, and that frame must skip it.
    always @(*) begin
        ts_wait_next  = meta_valid || (ts_wait_reg && !ts_valid);
        ts_stale_next = ts_stale_reg && !ts_valid;
        if (frame_start) begin
            ts_stale_next = ts_wait_next;
        end
    end

    // Leave out an answer in the sof cycle, which belongs to the frame before
    wire ts_take = ts_valid && !ts_stale_reg && !frame_start;

    // Keep both flags through a port reset, because the TSU still answers a
    // meta_valid given before it
    always @(posedge clk) begin
        if (!rst_n) begin
            ts_wait_reg  <= 1'b0;
            ts_stale_reg <= 1'b0;
        end else begin
            ts_wait_reg  <= ts_wait_next;
            ts_stale_reg <= ts_stale_next;
        end
    end

    // Keep the TSU result and the domain epochs of the frame
    always @(posedge clk) begin
        if (!rst_n) begin
            ts_local_reg  <= {`ATW_TS_W{1'b0}};
            ts_dom_reg    <= {`ATW_TS_W{1'b0}};
            ts_epoch_reg  <= {EW{1'b0}};
            dom_epoch_reg <= {(NUM_DOMAINS * EW) {1'b0}};
        end else begin
            if (ts_take) begin
                ts_local_reg <= ts_local;
                ts_dom_reg   <= ts_dom;
                ts_epoch_reg <= ts_step_epoch;
            end
            if (first_valid && first_sof) begin
                dom_epoch_reg <= dom_epoch;
            end
        end
    end

    // Pick the first failing check
    always @(*) begin
        reason = 8'd0;
        if (fcs_bad) begin
            reason[0] = 1'b1;
        end else if (truncated) begin
            reason[1] = 1'b1;
        end else if (bad_version) begin
            reason[2] = 1'b1;
        end else if (bad_type) begin
            reason[3] = 1'b1;
        end else if (length_bad) begin
            reason[4] = 1'b1;
        end else if (bad_domain) begin
            reason[5] = 1'b1;
        end else if (bad_sdo) begin
            reason[6] = 1'b1;
        end else if (bad_reserved) begin
            reason[7] = 1'b1;
        end
    end

    // Sort into a class
    always @(*) begin
        case (msg_type)
            `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP:     class_index = `ATW_CLASS_SYNC;
            `ATW_MSG_ANNOUNCE, `ATW_MSG_SIGNALING: class_index = `ATW_CLASS_ANNOUNCE;
            default:                               class_index = `ATW_CLASS_PDELAY;
        endcase
    end

    // Lay out the message body
    always @(*) begin
        body = {`ATW_BODY_W{1'b0}};
        case (msg_type)
            `ATW_MSG_SYNC, `ATW_MSG_FOLLOW_UP: begin
                body[`ATW_B_ORIGIN]   = msg_body[335:256];
                body[`ATW_B_CSRO]     = msg_body[175:144];
                body[`ATW_B_GM_TBI]   = msg_body[143:128];
                body[`ATW_B_GM_PHASE] = msg_body[127:32];
                body[`ATW_B_GM_FREQ]  = msg_body[31:0];
            end
            `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU: begin
                body[`ATW_B_PD_TS]     = msg_body[335:256];
                body[`ATW_B_PD_REQ_ID] = msg_body[255:176];
            end
            `ATW_MSG_ANNOUNCE: begin
                body[`ATW_B_UTC_OFFSET]  = msg_body[255:240];
                body[`ATW_B_PRIO1]       = msg_body[231:224];
                body[`ATW_B_QUALITY]     = msg_body[223:192];
                body[`ATW_B_PRIO2]       = msg_body[191:184];
                body[`ATW_B_GM_ID]       = msg_body[183:120];
                body[`ATW_B_STEPS]       = msg_body[119:104];
                body[`ATW_B_TIME_SOURCE] = msg_body[103:96];
                body[`ATW_B_TR_SLOT]     = trace_slot;
                body[`ATW_B_TR_LEN]      = trace_length;
                body[`ATW_B_TR_OVERFLOW] = trace_overflow;
                body[`ATW_B_TR_OWN_ID]   = trace_own_id;
                body[`ATW_B_TR_PORT]     = port_index;
                body[`ATW_B_TR_VALID]    = trace_valid;
            end
            `ATW_MSG_SIGNALING: begin
                body[`ATW_B_TARGET_ID]   = msg_body[335:256];
                body[`ATW_B_SIG_SUBTYPE] = msg_body[183:176];
                body[`ATW_B_SIG_INT0]    = msg_body[175:168];

                // The gPTP-capable TLV puts its flags right after the interval
                if (msg_body[199:176] == `ATW_ORG_SUB_GPTP_CAP) begin
                    body[`ATW_B_SIG_FLAGS] = msg_body[167:160];
                end else begin
                    body[`ATW_B_SIG_INT1]  = msg_body[167:160];
                    body[`ATW_B_SIG_INT2]  = msg_body[159:152];
                    body[`ATW_B_SIG_FLAGS] = msg_body[151:144];
                end
            end
            default: ;
        endcase
    end

    // Assemble the descriptor
    always @(*) begin
        msg_dom_epoch = dom_epoch_reg[0+:EW];
        for (i = 1; i < NUM_DOMAINS; i = i + 1) begin
            if (msg_dom == i[`ATW_DOM_W-1:0]) begin
                msg_dom_epoch = dom_epoch_reg[i*EW+:EW];
            end
        end

        desc = {DW{1'b0}};
        case (class_index)
            `ATW_CLASS_PDELAY: begin
                desc[`ATW_DP_TYPE]       = msg_type;
                desc[`ATW_DP_PORT_EPOCH] = port_epoch;
                desc[`ATW_DP_FLAGS]      = msg_flags;
                desc[`ATW_DP_SEQ]        = msg_seq;
                desc[`ATW_DP_CORR]       = msg_corr;
                desc[`ATW_DP_SRC_ID]     = msg_src_id;
                desc[`ATW_DP_TS_LOCAL]   = ts_local_reg;
                desc[`ATW_DP_TS]         = body[`ATW_B_PD_TS];
                desc[`ATW_DP_REQ_ID]     = body[`ATW_B_PD_REQ_ID];
            end
            `ATW_CLASS_SYNC: begin
                desc[`ATW_DS_TYPE]       = msg_type;
                desc[`ATW_DS_DOM]        = msg_dom;
                desc[`ATW_DS_PORT_EPOCH] = port_epoch;
                desc[`ATW_DS_DOM_EPOCH]  = msg_dom_epoch;
                desc[`ATW_DS_STEP_EPOCH] = ts_epoch_reg;
                desc[`ATW_DS_FLAGS]      = msg_flags;
                desc[`ATW_DS_SEQ]        = msg_seq;
                desc[`ATW_DS_CORR]       = msg_corr;
                desc[`ATW_DS_SRC_ID]     = msg_src_id;
                desc[`ATW_DS_TS_LOCAL]   = ts_local_reg;
                desc[`ATW_DS_TS_DOM]     = ts_dom_reg;
                desc[`ATW_DS_ORIGIN]     = body[`ATW_B_ORIGIN];
                desc[`ATW_DS_CSRO]       = body[`ATW_B_CSRO];
                desc[`ATW_DS_GM_TBI]     = body[`ATW_B_GM_TBI];
                desc[`ATW_DS_GM_PHASE]   = body[`ATW_B_GM_PHASE];
                desc[`ATW_DS_GM_FREQ]    = body[`ATW_B_GM_FREQ];
            end
            default: begin
                desc[`ATW_DA_TYPE]       = msg_type;
                desc[`ATW_DA_DOM]        = msg_dom;
                desc[`ATW_DA_PORT_EPOCH] = port_epoch;
                desc[`ATW_DA_DOM_EPOCH]  = msg_dom_epoch;
                desc[`ATW_DA_FLAGS]      = msg_flags[7:0];
                desc[`ATW_DA_SRC_ID]     = msg_src_id;
                desc[`ATW_DA_BODY]       = body[`ATW_DA_BODY_W-1:0];
            end
        endcase
    end

    // Last PTP beat whose bytes a descriptor word holds, and whether the word
    // also waits for the TSU result or for the end of the message
    function [5:0] word_beat;
        input [1:0] class_sel;
        input [XW-1:0] word_sel;
        begin
            word_beat = 6'd1;
            case (class_sel)
                `ATW_CLASS_PDELAY: begin
                    case (word_sel)
                        4'd0:    word_beat = 6'd15;
                        4'd1:    word_beat = 6'd14;
                        4'd2:    word_beat = 6'd14;
                        4'd4:    word_beat = 6'd21;
                        4'd5:    word_beat = 6'd26;
                        4'd6:    word_beat = 6'd25;
                        default: word_beat = 6'd1;
                    endcase
                end
                `ATW_CLASS_SYNC: begin
                    case (word_sel)
                        4'd0:    word_beat = 6'd15;
                        4'd1:    word_beat = 6'd14;
                        4'd2:    word_beat = 6'd14;
                        4'd3:    word_beat = 6'd14;
                        4'd5:    word_beat = 6'd21;
                        4'd6:    word_beat = 6'd21;
                        4'd7:    word_beat = 6'd35;
                        4'd8:    word_beat = 6'd35;
                        4'd9:    word_beat = 6'd37;
                        default: word_beat = 6'd1;
                    endcase
                end
                default: begin
                    case (word_sel)
                        4'd0:    word_beat = 6'd14;
                        4'd1:    word_beat = 6'd25;
                        4'd2:    word_beat = 6'd30;
                        4'd3:    word_beat = 6'd31;
                        default: word_beat = 6'd1;
                    endcase
                end
            endcase
        end
    endfunction

    function word_ts;
        input [1:0] class_sel;
        input [XW-1:0] word_sel;
        begin
            case (class_sel)
                `ATW_CLASS_PDELAY: word_ts = (word_sel >= 4'd2) && (word_sel <= 4'd4);
                `ATW_CLASS_SYNC:
                word_ts = (word_sel == 4'd0) || ((word_sel >= 4'd3) && (word_sel <= 4'd5));
                default: word_ts = 1'b0;
            endcase
        end
    endfunction

    function word_msg;
        input [1:0] class_sel;
        input [XW-1:0] word_sel;
        begin
            word_msg = (class_sel == `ATW_CLASS_ANNOUNCE) && (word_sel >= 4'd3);
        end
    endfunction

    function [XW-1:0] class_words;
        input [1:0] class_sel;
        begin
            case (class_sel)
                `ATW_CLASS_PDELAY: class_words = `ATW_DP_WORDS;
                `ATW_CLASS_SYNC:   class_words = `ATW_DS_WORDS;
                default:           class_words = `ATW_DA_WORDS;
            endcase
        end
    endfunction

    // Write the descriptor into a slot taken at sof. Each word goes in as
    // soon as the fields it holds are final, so no copy of the descriptor is
    // kept. A word whose last beat lies beyond messageLength keeps the zeros
    // the parser starts with.
    reg     [NW-1:0] written_reg;
    reg     [NW-1:0] written_next;
    reg              own_next;
    reg              want_reg;
    reg              want_next;
    reg              ts_seen_reg;
    reg              spill_reg;
    reg              spill_next;
    reg     [   1:0] spill_class_reg;
    reg     [   1:0] spill_class_next;
    reg     [NW-1:0] ready;
    reg              word_valid;
    reg     [XW-1:0] word_index;
    reg              store_open;
    wire             store_accept;
    reg              store_close;
    reg              store_keep;
    reg     [   1:0] store_class;
    reg     [NW-1:0] left;
    reg     [   1:0] write_class;
    reg     [  16:0] beat_bytes;
    integer          w;

    always @(*) begin
        write_class = spill_reg ? spill_class_reg : class_index;

        // Find the words that are final
        for (w = 0; w < NW; w = w + 1) begin
            beat_bytes = {10'd0, word_beat(write_class, w[XW-1:0]), 1'b0} + 17'd2;
            ready[w] = spill_reg ||
                ((frame_ptp_bytes >= 16'd4) &&
                 ({1'b0, frame_ptp_bytes} >= beat_bytes || {1'b0, frame_ptp_bytes} >= {1'b0, msg_length}) &&
                 (!word_ts(write_class, w[XW-1:0]) || ts_seen_reg) &&
                (!word_msg(write_class, w[XW-1:0]) || frame_ptp_bytes >= msg_length));
            ready[w] = ready[w] && !written_reg[w] &&
                ({28'd0, w[XW-1:0]} < {28'd0, class_words(write_class)});
        end

        // Write the lowest final word not yet written
        word_valid = 1'b0;
        word_index = {XW{1'b0}};
        for (w = NW - 1; w >= 0; w = w - 1) begin
            if (ready[w] && (spill_reg || own_reg)) begin
                word_valid = 1'b1;
                word_index = w[XW-1:0];
            end
        end
        written_next = written_reg;
        if (word_valid) begin
            written_next[word_index] = 1'b1;
        end
        for (w = 0; w < NW; w = w + 1) begin
            left[w] = !written_next[w] && ({28'd0, w[XW-1:0]} < {28'd0, class_words(write_class)});
        end

        own_next         = own_reg;
        want_next        = want_reg;
        spill_next       = spill_reg;
        spill_class_next = spill_class_reg;
        store_open       = 1'b0;
        store_close      = 1'b0;
        store_keep       = 1'b0;
        store_class      = write_class;

        // Close a spilled descriptor with its last word
        if (spill_reg && (left == {NW{1'b0}})) begin
            store_close = 1'b1;
            store_keep  = 1'b1;
            spill_next  = 1'b0;
        end

        // At the verdict close the slot, or keep writing a kept descriptor
        if (fire && own_reg) begin
            own_next = 1'b0;
            if (!pushed || (left == {NW{1'b0}})) begin
                store_close = 1'b1;
                store_keep  = pushed;
            end else begin
                spill_next       = 1'b1;
                spill_class_next = class_index;
            end
        end
        if (fire) begin
            want_next = 1'b0;
        end

        // Ask for a slot from sof until one is open, once a spill is done
        if (frame_start) begin
            want_next = 1'b1;
        end
        if (want_next && !own_next && !spill_next) begin
            store_open = 1'b1;
        end
        if (port_rst) begin
            own_next   = 1'b0;
            want_next  = frame_start;
            spill_next = 1'b0;
            store_open = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            written_reg     <= {NW{1'b0}};
            own_reg         <= 1'b0;
            want_reg        <= 1'b0;
            ts_seen_reg     <= 1'b0;
            spill_reg       <= 1'b0;
            spill_class_reg <= 2'd0;
        end else begin
            written_reg     <= written_next;
            own_reg         <= own_next;
            want_reg        <= want_next;
            spill_reg       <= spill_next;
            spill_class_reg <= spill_class_next;
            if (store_open && store_accept) begin
                own_reg     <= 1'b1;
                want_reg    <= 1'b0;
                written_reg <= {NW{1'b0}};
            end
            if (frame_start) begin
                ts_seen_reg <= 1'b0;
            end else if (ts_take) begin
                ts_seen_reg <= 1'b1;
            end
        end
    end

    wire [WW-1:0] store_word_data;
    wire          store_step_moved;
    wire          store_dom_moved;
    wire [EW-1:0] store_step_epoch;
    wire [EW-1:0] store_dom_epoch;

    // Store by class, a full class or a frame without a slot drops the descriptor
    atw_desc_store #(
        .NUM_DOMAINS(NUM_DOMAINS)
    ) u_store (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .port_epoch     (port_epoch),
        .dom_epoch      (dom_epoch),
        .dom_step_epoch (dom_step_epoch),
        .dom_stepped    (dom_stepped),
        .dom_rst_rise   (dom_rst_rise),
        .class_room     (class_room),
        .s_open         (store_open),
        .s_open_accept  (store_accept),
        .s_word_valid   (word_valid),
        .s_word_index   (word_index),
        .s_word_data    (desc[word_index*WW+:WW]),
        .s_word_dom     (msg_dom),
        .s_close        (store_close),
        .s_keep         (store_keep),
        .s_class        (store_class),
        .desc_valid     (desc_valid),
        .desc_req       (desc_req),
        .desc_grant     (desc_grant),
        .desc_word_valid(desc_word_valid),
        .desc_word_data (store_word_data),
        .desc_word_last (desc_word_last),
        .desc_word_drop (desc_word_drop),
        .desc_step_moved(store_step_moved),
        .desc_dom_moved (store_dom_moved),
        .desc_step_epoch(store_step_epoch),
        .desc_dom_epoch (store_dom_epoch),
        .epoch_drop     (epoch_drop)
    );

    // Put the offered epochs into word 0 of a descriptor whose domain advanced
    reg [WW-1:0] out_word;

    always @(*) begin
        out_word = store_word_data;
        if (desc_word_valid[`ATW_CLASS_SYNC]) begin
            if (store_dom_moved) begin
                out_word[`ATW_DS_DOM_EPOCH] = store_dom_epoch;
            end
            if (store_step_moved) begin
                out_word[`ATW_DS_STEP_EPOCH] = store_step_epoch;
            end
        end
        if (desc_word_valid[`ATW_CLASS_ANNOUNCE] && store_dom_moved) begin
            out_word[`ATW_DA_DOM_EPOCH] = store_dom_epoch;
        end
    end

    assign desc_word_data = out_word;

    // Release the trace slot
    always @(posedge clk) begin
        if (!rst_n) begin
            done_valid_reg <= 1'b0;
            done_slot_reg  <= {`ATW_TRACE_SLOT_W{1'b0}};
            done_keep_reg  <= 1'b0;
        end else begin
            done_valid_reg <= (fire && trace_valid) || trace_release;
            done_slot_reg  <= trace_release ? trace_release_slot : trace_slot;
            done_keep_reg  <= fire && trace_valid && pushed;
        end
    end

    assign tr_done_valid = done_valid_reg;
    assign tr_done_slot  = done_slot_reg;
    assign tr_done_keep  = done_keep_reg;

    // Collect counter events
    always @(*) begin
        event_next                    = {NUM_COUNTERS{1'b0}};
        event_next[CNT_FRAMES]        = fire;
        event_next[CNT_PTP]           = counted;
        event_next[CNT_GOOD]          = good;
        event_next[CNT_FCS]           = counted && reason[0];
        event_next[CNT_TRUNCATED]     = counted && reason[1];
        event_next[CNT_VERSION]       = counted && reason[2];
        event_next[CNT_TYPE]          = counted && reason[3];
        event_next[CNT_LENGTH]        = counted && reason[4];
        event_next[CNT_DOMAIN]        = counted && reason[5];
        event_next[CNT_SDO]           = counted && reason[6];
        event_next[CNT_RESERVED]      = counted && reason[7];
        event_next[CNT_DROP_PDELAY]   = dropped && (class_index == `ATW_CLASS_PDELAY);
        event_next[CNT_DROP_SYNC]     = dropped && (class_index == `ATW_CLASS_SYNC);
        event_next[CNT_DROP_ANNOUNCE] = dropped && (class_index == `ATW_CLASS_ANNOUNCE);
        event_next[CNT_TRACE_DROP]    = trace_drop;
        event_next[CNT_DROP_EPOCH]    = epoch_drop;
    end

    // Saturate the counters, a clear in the same cycle keeps the new event
    always @(*) begin
        for (i = 0; i < NUM_COUNTERS; i = i + 1) begin
            count_value = count_reg[i*32+:32];
            if (decoded && reg_write && word == i[5:0]) begin
                count_value = 32'd0;
            end
            if (event_reg[i] && count_value != 32'hFFFF_FFFF) begin
                count_value = count_value + 1'b1;
            end
            count_next[i*32+:32] = count_value;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            event_reg    <= {NUM_COUNTERS{1'b0}};
            count_reg    <= {(NUM_COUNTERS * 32) {1'b0}};
            drop_irq_reg <= 1'b0;
        end else begin
            event_reg    <= event_next;
            count_reg    <= count_next;
            drop_irq_reg <= dropped;
        end
    end

    // Answer register reads
    always @(posedge clk) begin
        if (!rst_n) begin
            rdata_reg <= 32'd0;
            hit_reg   <= 1'b0;
        end else begin
            hit_reg   <= decoded;
            rdata_reg <= 32'd0;
            if (decoded && !reg_write) begin
                rdata_reg <= count_reg[word*32+:32];
            end
        end
    end

    assign reg_rdata = rdata_reg;
    assign reg_hit = hit_reg;

    assign irq_event = {
        {(`ATW_IRQ_W - 1 - `ATW_IRQ_CLASS_DROP) {1'b0}}, drop_irq_reg, {`ATW_IRQ_CLASS_DROP{1'b0}}
    };

endmodule
