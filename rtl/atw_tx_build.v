// Egress frame builder

`include "atw_defs.vh"

module atw_tx_build #(
    parameter TRACE_DEPTH = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [ `ATW_PORT_W-1:0] port_index,
    input wire                    port_rst,
    input wire [`ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [            47:0] src_mac,

    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [                2:0] s_line,
    input  wire [   `ATW_TXREQ_W-1:0] s_req,
    input  wire [`ATW_TXB_SLOT_W-1:0] s_slot,

    output wire                                        body_rd_en,
    output wire [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] body_rd_addr,
    input  wire [                 `ATW_TXB_DATA_W-1:0] body_rd_data,
    output wire                                        done,

    output wire                         tr_rd_valid,
    input  wire                         tr_rd_ready,
    output wire [      `ATW_PORT_W-1:0] tr_rd_port,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_rd_slot,
    output wire [                  5:0] tr_rd_index,
    input  wire                         tr_rsp_valid,
    input  wire [                 63:0] tr_rsp_data,
    output wire                         tr_hold_valid,
    output wire [      `ATW_PORT_W-1:0] tr_hold_port,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_hold_slot,
    output wire                         tr_hold_set,

    output wire                    m_valid,
    output wire [ `ATW_BEAT_W-1:0] m_data,
    output wire                    m_sof,
    output wire                    m_eof,
    output wire                    m_err,
    input  wire                    m_ready,
    output wire [`ATW_TXREQ_W-1:0] m_req,

    output wire underrun
);

    localparam BW = `ATW_BEAT_W;
    localparam LEVEL_W = $clog2(TRACE_DEPTH + 1);
    localparam PREFETCH = 2;
    localparam TRACE_MAX = 64;

    // Builder states
    localparam [1:0] ST_IDLE = 2'd0;
    localparam [1:0] ST_PREP = 2'd1;
    localparam [1:0] ST_SEND = 2'd2;

    // Word positions inside the PTP message
    localparam [7:0] W_BODY = 8'd17;
    localparam [7:0] W_TRACE = 8'd34;
    localparam [7:0] ETH_WORDS = 8'd7;
    localparam [47:0] PTP_DA = `ATW_PTP_DA;
    localparam XW = `ATW_TXB_INDEX_W;
    localparam BODY_DEPTH = 2;

    wire [15:0] port_number = {13'd0, port_index} + 16'd1;

    reg [1:0] state_reg;
    reg [1:0] state_next;
    reg [2:0] line_reg;
    reg [2:0] line_next;
    reg [`ATW_TXREQ_W-1:0] req_reg;
    reg [`ATW_TXREQ_W-1:0] req_next;
    reg tlv_reg;
    reg tlv_next;
    reg [`ATW_PORT_W-1:0] tr_port_reg;
    reg [`ATW_PORT_W-1:0] tr_port_next;
    reg [`ATW_TRACE_SLOT_W-1:0] tr_slot_reg;
    reg [`ATW_TRACE_SLOT_W-1:0] tr_slot_next;
    reg [6:0] tr_len_reg;
    reg [6:0] tr_len_next;
    reg [6:0] rd_count_reg;
    reg [6:0] rd_count_next;
    reg [LEVEL_W-1:0] inflight_reg;
    reg [LEVEL_W-1:0] inflight_next;
    reg hold_valid_reg;
    reg hold_valid_next;
    reg hold_set_reg;
    reg hold_set_next;
    reg [15:0] msg_len_reg;
    reg [15:0] msg_len_next;
    reg [9:0] last_beat_reg;
    reg [9:0] last_beat_next;
    reg [9:0] beat_reg;
    reg [9:0] beat_next;
    reg out_valid_reg;
    reg out_valid_next;
    reg [BW-1:0] out_data_reg;
    reg [BW-1:0] out_data_next;
    reg out_sof_reg;
    reg out_sof_next;
    reg out_eof_reg;
    reg out_eof_next;
    reg bad_reg;
    reg bad_next;
    reg underrun_reg;
    reg underrun_next;
    reg has_body_reg;
    reg has_body_next;
    reg [`ATW_TXB_SLOT_W-1:0] slot_reg;
    reg [`ATW_TXB_SLOT_W-1:0] slot_next;
    reg [XW-1:0] body_last_reg;
    reg [XW-1:0] body_last_next;
    reg [XW:0] body_count_reg;
    reg [XW:0] body_count_next;
    reg body_inflight_reg;
    reg body_inflight_next;

    wire one_step = req_reg[`ATW_Q_ONE_STEP];
    wire body_valid;
    wire body_ready;
    wire [`ATW_TXB_DATA_W-1:0] body_data;
    wire [1:0] body_level;
    wire fifo_valid;
    wire fifo_ready;
    wire [63:0] fifo_data;
    wire [LEVEL_W-1:0] fifo_level;
    wire rd_fire = tr_rd_valid && tr_rd_ready;
    wire rsp_take = tr_rsp_valid && (inflight_reg != {LEVEL_W{1'b0}}) && !port_rst;
    wire take = s_valid && s_ready;
    wire out_fire = out_valid_reg && m_ready;

    reg start;
    reg load;
    reg [9:0] gen_beat;
    reg [8:0] gen_word;
    reg [BW-1:0] word;
    reg trace_word;
    reg trace_pop;
    reg [8:0] trace_offset;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [15:0] frame_bytes;
    reg [8:0] image_index;
    /* verilator lint_on UNUSEDSIGNAL */
    reg image_word;
    reg body_pop;
    reg body_late;
    reg body_room;
    reg [6:0] trace_entry;
    reg [1:0] trace_part;
    reg [63:0] entry;
    reg [3:0] msg_type;
    reg [7:0] control;
    reg [15:0] flags;
    reg announce_tlv;
    reg [15:0] announce_len;
    reg [LEVEL_W:0] room;
    reg [LEVEL_W-1:0] need;

    // A slot word still in flight when the frame ends is refused by the cleared FIFO
    assign s_ready = (state_reg == ST_IDLE) && (inflight_reg == {LEVEL_W{1'b0}}) && !port_rst;

    // Read the slot ahead of the frame, one word in flight at most
    assign body_rd_en = (state_reg != ST_IDLE) && has_body_reg && body_room &&
                        (body_count_reg <= {1'b0, body_last_reg}) && !port_rst;
    assign body_rd_addr = {slot_reg, body_count_reg[XW-1:0]};
    assign done = out_fire && out_eof_reg;

    assign tr_rd_valid = (state_reg != ST_IDLE) && tlv_reg && (rd_count_reg != tr_len_reg) &&
                         (room < TRACE_DEPTH) && !port_rst;
    assign tr_rd_port = tr_port_reg;
    assign tr_rd_slot = tr_slot_reg;
    assign tr_rd_index = rd_count_reg[5:0];
    assign tr_hold_valid = hold_valid_reg;
    assign tr_hold_port = tr_port_reg;
    assign tr_hold_slot = tr_slot_reg;
    assign tr_hold_set = hold_set_reg;

    assign m_valid = out_valid_reg;
    assign m_data = out_data_reg;
    assign m_sof = out_sof_reg;
    assign m_eof = out_eof_reg;
    assign m_err = out_eof_reg && bad_reg;
    assign m_req = {req_reg[`ATW_TXREQ_W-1:16], msg_type, req_reg[11:0]};
    assign underrun = underrun_reg;

    // Prefetched pathTrace entries
    atw_fifo #(
        .WIDTH(64),
        .DEPTH(TRACE_DEPTH)
    ) u_trace_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (port_rst || (state_reg == ST_IDLE)),
        .s_valid(rsp_take),
        .s_ready(fifo_ready),
        .s_data (tr_rsp_data),
        .m_valid(fifo_valid),
        .m_ready(trace_pop),
        .m_data (fifo_data),
        .level  (fifo_level)
    );

    // Slot words of the frame
    atw_fifo #(
        .WIDTH(`ATW_TXB_DATA_W),
        .DEPTH(BODY_DEPTH)
    ) u_body_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (port_rst || (state_reg == ST_IDLE)),
        .s_valid(body_inflight_reg),
        .s_ready(body_ready),
        .s_data (body_rd_data),
        .m_valid(body_valid),
        .m_ready(body_pop),
        .m_data (body_data),
        .level  (body_level)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_fifo = fifo_ready ^ body_ready;
    /* verilator lint_on UNUSEDSIGNAL */

    // Last slot word of a line, a Sync has a body only when one-step
    function [XW-1:0] body_last;
        input [2:0] line;
        begin
            case (line)
                `ATW_TXQ_SYNC, `ATW_TXQ_FOLLOW_UP: body_last = 3'd6;
                `ATW_TXQ_ANNOUNCE:                 body_last = 3'd5;
                `ATW_TXQ_SIGNALING:                body_last = 3'd4;
                default:                           body_last = 3'd3;
            endcase
        end
    endfunction

    // Message type, control field and flags of the line
    always @(*) begin
        case (line_reg)
            `ATW_TXQ_PD_RESP:   msg_type = `ATW_MSG_PDELAY_RESP;
            `ATW_TXQ_SYNC:      msg_type = `ATW_MSG_SYNC;
            `ATW_TXQ_FOLLOW_UP: msg_type = `ATW_MSG_FOLLOW_UP;
            `ATW_TXQ_PD_RFU:    msg_type = `ATW_MSG_PDELAY_RFU;
            `ATW_TXQ_PD_REQ:    msg_type = `ATW_MSG_PDELAY_REQ;
            `ATW_TXQ_ANNOUNCE:  msg_type = `ATW_MSG_ANNOUNCE;
            default:            msg_type = `ATW_MSG_SIGNALING;
        endcase
        case (line_reg)
            `ATW_TXQ_SYNC:      control = 8'h00;
            `ATW_TXQ_FOLLOW_UP: control = 8'h02;
            default:            control = 8'h05;
        endcase
        flags = req_reg[`ATW_Q_FLAGS];
        if (line_reg == `ATW_TXQ_SYNC) begin
            flags[`ATW_FLAG_TWO_STEP] = !one_step;
        end
        if (line_reg == `ATW_TXQ_PD_RESP && one_step) begin
            flags[`ATW_FLAG_TWO_STEP] = 1'b0;
        end
    end

    // Length of a new request
    always @(*) begin
        announce_tlv = s_req[`ATW_Q_TR_VALID] && !s_req[`ATW_Q_TR_OVERFLOW] &&
                       ({1'b0, s_req[`ATW_Q_TR_LEN]} <= TRACE_MAX[7:0]);
        announce_len = `ATW_LEN_ANNOUNCE + (announce_tlv ? 16'd12 + {6'd0, s_req[`ATW_Q_TR_LEN], 3'd0} : 16'd0);
        case (s_line)
            `ATW_TXQ_SYNC:
            msg_len_next = s_req[`ATW_Q_ONE_STEP] ? `ATW_LEN_SYNC_1STEP : `ATW_LEN_SYNC_2STEP;
            `ATW_TXQ_FOLLOW_UP: msg_len_next = `ATW_LEN_FOLLOW_UP;
            `ATW_TXQ_ANNOUNCE: msg_len_next = announce_len;
            `ATW_TXQ_SIGNALING: msg_len_next = `ATW_LEN_SIGNALING;
            default: msg_len_next = `ATW_LEN_PDELAY;
        endcase
        frame_bytes    = (msg_len_next < 16'd46) ? 16'd60 : msg_len_next + 16'd14;
        last_beat_next = frame_bytes[10:1] + 10'd1;
        if (!take) begin
            msg_len_next   = msg_len_reg;
            last_beat_next = last_beat_reg;
        end
    end

    // Next beat of the frame
    always @(*) begin
        start = (state_reg == ST_PREP) && (fifo_level >= need || !tlv_reg);
        load = start || (out_fire && !out_eof_reg);
        gen_beat = start ? 10'd0 : beat_reg + 10'd1;
        gen_word = gen_beat[8:0] - {1'b0, ETH_WORDS};
        trace_offset = gen_word - {1'b0, W_TRACE};
        trace_entry = trace_offset[8:2];
        trace_part = trace_offset[1:0];
        trace_word = tlv_reg && gen_beat >= 10'd7 && gen_word >= {1'b0, W_TRACE} &&
                     {gen_word, 1'b0} < msg_len_reg[9:0];
        entry = (trace_entry < tr_len_reg) ? fifo_data : cfg_clock_id;
        trace_pop = load && trace_word && (trace_entry < tr_len_reg) && (trace_part == 2'd3) && fifo_valid;
        underrun_next = load && trace_word && (trace_entry < tr_len_reg) && !fifo_valid;

        // Slot image from correctionField (message word 4) and from the body on
        image_index = (gen_word < {1'b0, W_BODY}) ? gen_word - 9'd4 : gen_word - (9'd17 - 9'd4);
        image_word = has_body_reg && gen_beat >= 10'd7 && {gen_word, 1'b0} < msg_len_reg[9:0] &&
                     ((gen_word >= 9'd4 && gen_word < 9'd8) || (gen_word >= {1'b0, W_BODY} && !trace_word));
        body_pop = load && image_word && (image_index[1:0] == 2'd3);
        body_late = load && image_word && !body_valid;
        body_room = ({1'b0, body_level} + {2'd0, body_inflight_reg}) < BODY_DEPTH;
    end

    // Up to PREFETCH entries before the frame starts
    always @(*) begin
        need = (tr_len_reg < PREFETCH) ? tr_len_reg[LEVEL_W-1:0] : PREFETCH[LEVEL_W-1:0];
        room = {1'b0, fifo_level} + {1'b0, inflight_reg};
    end

    // Build the frame image, with zeros where the editor places the FCS
    always @(*) begin
        word = {BW{1'b0}};
        if (gen_beat < 10'd7) begin
            case (gen_beat[2:0])
                3'd0:    word = PTP_DA[47:32];
                3'd1:    word = PTP_DA[31:16];
                3'd2:    word = PTP_DA[15:0];
                3'd3:    word = src_mac[47:32];
                3'd4:    word = src_mac[31:16];
                3'd5:    word = src_mac[15:0];
                default: word = `ATW_ETHERTYPE_PTP;
            endcase
        end else if ({gen_word, 1'b0} >= msg_len_reg[9:0]) begin
            word = {BW{1'b0}};
        end else if (gen_word < {1'b0, W_BODY}) begin
            case (gen_word[4:0])
                5'd0:
                word = {req_reg[`ATW_Q_MAJOR_SDO], msg_type, `ATW_MINOR_VERSION, `ATW_VERSION_PTP};
                5'd1: word = msg_len_reg;
                5'd2: word = {req_reg[`ATW_Q_DOMAIN_NUM], req_reg[`ATW_Q_MINOR_SDO]};
                5'd3: word = flags;
                5'd4, 5'd5, 5'd6, 5'd7:
                word = image_word ? body_data[{~image_index[1:0], 4'd0}+:BW] : 16'd0;
                5'd10: word = cfg_clock_id[63:48];
                5'd11: word = cfg_clock_id[47:32];
                5'd12: word = cfg_clock_id[31:16];
                5'd13: word = cfg_clock_id[15:0];
                5'd14: word = port_number;
                5'd15: word = req_reg[`ATW_Q_SEQ];
                5'd16: word = {control, req_reg[`ATW_Q_LOG_INT]};
                default: word = 16'd0;
            endcase
        end else if (trace_word) begin
            word = entry[{~trace_part, 4'd0}+:BW];
        end else if (image_word) begin
            word = body_data[{~image_index[1:0], 4'd0}+:BW];
        end
    end

    // Request, trace reads and output beats
    always @(*) begin
        state_next         = state_reg;
        line_next          = line_reg;
        req_next           = req_reg;
        tlv_next           = tlv_reg;
        tr_port_next       = tr_port_reg;
        tr_slot_next       = tr_slot_reg;
        tr_len_next        = tr_len_reg;
        rd_count_next      = rd_count_reg;
        inflight_next      = inflight_reg;
        hold_valid_next    = 1'b0;
        hold_set_next      = 1'b0;
        beat_next          = beat_reg;
        out_valid_next     = out_valid_reg;
        out_data_next      = out_data_reg;
        out_sof_next       = out_sof_reg;
        out_eof_next       = out_eof_reg;
        bad_next           = bad_reg;
        has_body_next      = has_body_reg;
        slot_next          = slot_reg;
        body_last_next     = body_last_reg;
        body_count_next    = body_count_reg;
        body_inflight_next = body_rd_en;
        if (body_rd_en) begin
            body_count_next = body_count_reg + 1'b1;
        end

        // Latch the request and its source trace
        if (take) begin
            state_next = ST_PREP;
            line_next = s_line;
            req_next = s_req;
            tlv_next = (s_line == `ATW_TXQ_ANNOUNCE) && announce_tlv;
            tr_port_next = s_req[`ATW_Q_TR_PORT];
            tr_slot_next = s_req[`ATW_Q_TR_SLOT];
            tr_len_next = s_req[`ATW_Q_TR_LEN];
            rd_count_next = 7'd0;
            bad_next = 1'b0;
            hold_valid_next = (s_line == `ATW_TXQ_ANNOUNCE) && announce_tlv && (s_req[`ATW_Q_TR_LEN] != 7'd0);
            has_body_next = s_req[`ATW_Q_HAS_BODY];
            slot_next = s_slot;
            body_last_next = body_last(s_line);
            body_count_next = {(XW + 1) {1'b0}};
            hold_set_next = 1'b1;
        end

        // Read ahead
        if (rd_fire) begin
            rd_count_next = rd_count_reg + 1'b1;
        end
        if (rd_fire && !rsp_take) begin
            inflight_next = inflight_reg + 1'b1;
        end else if (rsp_take && !rd_fire) begin
            inflight_next = inflight_reg - 1'b1;
        end

        // Send one beat per cycle
        if (out_fire) begin
            out_valid_next = 1'b0;
            if (out_eof_reg) begin
                state_next      = ST_IDLE;
                hold_valid_next = tlv_reg && (tr_len_reg != 7'd0);
                hold_set_next   = 1'b0;
            end
        end
        if (load) begin
            state_next     = ST_SEND;
            beat_next      = gen_beat;
            out_valid_next = 1'b1;
            out_data_next  = word;
            out_sof_next   = start;
            out_eof_next   = (gen_beat == last_beat_reg);
        end
        // End the frame with err rather than send a word that is not there
        if (underrun_next || body_late) begin
            bad_next = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            state_reg         <= ST_IDLE;
            line_reg          <= 3'd0;
            req_reg           <= {`ATW_TXREQ_W{1'b0}};
            tlv_reg           <= 1'b0;
            tr_port_reg       <= {`ATW_PORT_W{1'b0}};
            tr_slot_reg       <= {`ATW_TRACE_SLOT_W{1'b0}};
            tr_len_reg        <= 7'd0;
            rd_count_reg      <= 7'd0;
            inflight_reg      <= {LEVEL_W{1'b0}};
            hold_valid_reg    <= 1'b0;
            hold_set_reg      <= 1'b0;
            msg_len_reg       <= 16'd0;
            last_beat_reg     <= 10'd0;
            beat_reg          <= 10'd0;
            out_valid_reg     <= 1'b0;
            out_data_reg      <= {BW{1'b0}};
            out_sof_reg       <= 1'b0;
            out_eof_reg       <= 1'b0;
            bad_reg           <= 1'b0;
            underrun_reg      <= 1'b0;
            has_body_reg      <= 1'b0;
            slot_reg          <= {`ATW_TXB_SLOT_W{1'b0}};
            body_last_reg     <= {XW{1'b0}};
            body_count_reg    <= {(XW + 1) {1'b0}};
            body_inflight_reg <= 1'b0;
        end else begin
            state_reg         <= state_next;
            line_reg          <= line_next;
            req_reg           <= req_next;
            tlv_reg           <= tlv_next;
            tr_port_reg       <= tr_port_next;
            tr_slot_reg       <= tr_slot_next;
            tr_len_reg        <= tr_len_next;
            rd_count_reg      <= rd_count_next;
            inflight_reg      <= inflight_next;
            hold_valid_reg    <= hold_valid_next;
            hold_set_reg      <= hold_set_next;
            msg_len_reg       <= msg_len_next;
            last_beat_reg     <= last_beat_next;
            beat_reg          <= beat_next;
            out_valid_reg     <= out_valid_next;
            out_data_reg      <= out_data_next;
            out_sof_reg       <= out_sof_next;
            out_eof_reg       <= out_eof_next;
            bad_reg           <= bad_next;
            underrun_reg      <= underrun_next;
            has_body_reg      <= has_body_next;
            slot_reg          <= slot_next;
            body_last_reg     <= body_last_next;
            body_count_reg    <= body_count_next;
            body_inflight_reg <= body_inflight_next;
        end
    end

endmodule
