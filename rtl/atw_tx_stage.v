// TX body writer of an engine

`include "atw_defs.vh"

module atw_tx_stage #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_rst,

    input  wire                    load,
    input  wire [PORT_INDEX_W-1:0] load_port,
    input  wire [             2:0] load_line,
    input  wire                    load_origin_now,
    input  wire [ `ATW_BODY_W-1:0] load_body,
    input  wire [  `ATW_IVL_W-1:0] load_corr,
    output wire                    busy,

    output wire                    m_valid,
    output wire [PORT_INDEX_W-1:0] m_port,
    output wire [  `ATW_BWR_W-1:0] m_data,
    input  wire                    m_ready
);

    localparam BW = `ATW_BEAT_W;
    localparam XW = `ATW_TXB_INDEX_W;
    localparam [23:0] ORG_ID = `ATW_ORG_ID_8021;
    localparam [23:0] FU_INFO = `ATW_ORG_SUB_FU_INFO;
    localparam [23:0] GPTP_CAP = `ATW_ORG_SUB_GPTP_CAP;

    reg                     busy_reg;
    reg                     busy_next;
    reg  [PORT_INDEX_W-1:0] port_reg;
    reg  [PORT_INDEX_W-1:0] port_next;
    reg  [             2:0] line_reg;
    reg  [             2:0] line_next;
    reg  [             2:0] layout_reg;
    reg  [             2:0] layout_next;
    reg  [ `ATW_BODY_W-1:0] fields_reg;
    reg  [ `ATW_BODY_W-1:0] fields_next;
    reg  [  `ATW_IVL_W-1:0] corr_reg;
    reg  [  `ATW_IVL_W-1:0] corr_next;
    reg  [          XW-1:0] index_reg;
    reg  [          XW-1:0] index_next;
    reg  [          XW-1:0] last_reg;
    reg  [          XW-1:0] last_next;
    reg  [            63:0] word_reg;
    reg  [            63:0] word_next;

    reg  [             2:0] layout;
    reg  [ `ATW_BODY_W-1:0] fields;

    wire                    fire = m_valid && m_ready;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [   NUM_PORTS-1:0] target_rst_bits = port_rst >> port_reg;
    wire [   NUM_PORTS-1:0] load_rst_bits = port_rst >> load_port;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                    target_rst = target_rst_bits[0];

    assign busy    = busy_reg;
    assign m_valid = busy_reg && !target_rst;
    assign m_port  = port_reg;
    assign m_data  = {index_reg == last_reg, line_reg, index_reg, word_reg};

    // Words of a body, the last one is the index below
    function [XW-1:0] last_index;
        input [2:0] line;
        begin
            case (line)
                `ATW_TXQ_FOLLOW_UP: last_index = 3'd6;
                `ATW_TXQ_ANNOUNCE:  last_index = 3'd5;
                `ATW_TXQ_SIGNALING: last_index = 3'd4;
                default:            last_index = 3'd3;
            endcase
        end
    endfunction

    // Message word of the slot image: correctionField, then the body
    function [BW-1:0] image_word;
        input [4:0] position;
        input [2:0] line;
        input [`ATW_BODY_W-1:0] body;
        input [`ATW_IVL_W-1:0] corr;
        reg [7:0] subtype;
        reg [6:0] trace_len;
        reg [4:0] index;
        begin
            image_word = 16'd0;
            subtype    = body[`ATW_B_SIG_SUBTYPE];
            trace_len  = body[`ATW_B_TR_LEN];
            index      = position - 5'd4;
            if (position < 5'd4) begin
                image_word = corr[{~position[1:0], 4'd0}+:BW];
            end else begin
                case (line)
                    `ATW_TXQ_FOLLOW_UP: begin
                        case (index)
                            5'd0:    image_word = body[79:64];
                            5'd1:    image_word = body[63:48];
                            5'd2:    image_word = body[47:32];
                            5'd3:    image_word = body[31:16];
                            5'd4:    image_word = body[15:0];
                            5'd5:    image_word = `ATW_TLV_ORG_EXT;
                            5'd6:    image_word = 16'd28;
                            5'd7:    image_word = ORG_ID[23:8];
                            5'd8:    image_word = {ORG_ID[7:0], FU_INFO[23:16]};
                            5'd9:    image_word = FU_INFO[15:0];
                            5'd10:   image_word = body[111:96];
                            5'd11:   image_word = body[95:80];
                            5'd12:   image_word = body[127:112];
                            5'd13:   image_word = body[223:208];
                            5'd14:   image_word = body[207:192];
                            5'd15:   image_word = body[191:176];
                            5'd16:   image_word = body[175:160];
                            5'd17:   image_word = body[159:144];
                            5'd18:   image_word = body[143:128];
                            5'd19:   image_word = body[255:240];
                            5'd20:   image_word = body[239:224];
                            default: image_word = 16'd0;
                        endcase
                    end
                    `ATW_TXQ_PD_RESP, `ATW_TXQ_PD_RFU: begin
                        case (index)
                            5'd0:    image_word = body[79:64];
                            5'd1:    image_word = body[63:48];
                            5'd2:    image_word = body[47:32];
                            5'd3:    image_word = body[31:16];
                            5'd4:    image_word = body[15:0];
                            5'd5:    image_word = body[159:144];
                            5'd6:    image_word = body[143:128];
                            5'd7:    image_word = body[127:112];
                            5'd8:    image_word = body[111:96];
                            5'd9:    image_word = body[95:80];
                            default: image_word = 16'd0;
                        endcase
                    end
                    `ATW_TXQ_ANNOUNCE: begin
                        case (index)
                            5'd5:    image_word = body[`ATW_B_UTC_OFFSET];
                            5'd6:    image_word = {8'h00, body[`ATW_B_PRIO1]};
                            5'd7:    image_word = body[55:40];
                            5'd8:    image_word = body[39:24];
                            5'd9:    image_word = {body[`ATW_B_PRIO2], body[127:120]};
                            5'd10:   image_word = body[119:104];
                            5'd11:   image_word = body[103:88];
                            5'd12:   image_word = body[87:72];
                            5'd13:   image_word = {body[71:64], body[143:136]};
                            5'd14:   image_word = {body[135:128], body[`ATW_B_TIME_SOURCE]};
                            5'd15:   image_word = `ATW_TLV_PATH_TRACE;
                            5'd16:   image_word = {6'd0, trace_len + 7'd1, 3'd0};
                            default: image_word = 16'd0;
                        endcase
                    end
                    `ATW_TXQ_SIGNALING: begin
                        case (index)
                            5'd0: image_word = body[79:64];
                            5'd1: image_word = body[63:48];
                            5'd2: image_word = body[47:32];
                            5'd3: image_word = body[31:16];
                            5'd4: image_word = body[15:0];
                            5'd5: image_word = `ATW_TLV_ORG_EXT;
                            5'd6: image_word = 16'd12;
                            5'd7: image_word = ORG_ID[23:8];
                            5'd8: image_word = {ORG_ID[7:0], 8'h00};
                            5'd9: image_word = {8'h00, subtype};
                            5'd10:
                            image_word = ({16'd0, subtype} == GPTP_CAP) ?
                                           {body[`ATW_B_SIG_INT0], body[`ATW_B_SIG_FLAGS]} :
                                           {body[`ATW_B_SIG_INT0], body[`ATW_B_SIG_INT1]};
                            5'd11:
                            image_word = ({16'd0, subtype} == GPTP_CAP) ?
                                           16'd0 : {body[`ATW_B_SIG_INT2], body[`ATW_B_SIG_FLAGS]};
                            default: image_word = 16'd0;
                        endcase
                    end
                    default: image_word = 16'd0;
                endcase
            end
        end
    endfunction

    // Lay out a Sync, which has a body only when one-step, as a Follow_Up, its origin zero when the editor fills it
    always @(*) begin
        layout = (load_line == `ATW_TXQ_SYNC) ? `ATW_TXQ_FOLLOW_UP : load_line;
        fields = load_body;
        if (load_origin_now) begin
            fields[`ATW_B_ORIGIN] = {`ATW_WTS_W{1'b0}};
        end
    end

    // Copy the body on a post, then write one word a cycle
    always @(*) begin
        busy_next   = busy_reg;
        port_next   = port_reg;
        line_next   = line_reg;
        layout_next = layout_reg;
        fields_next = fields_reg;
        corr_next   = corr_reg;
        index_next  = index_reg;
        last_next   = last_reg;

        if (fire) begin
            index_next = index_reg + 1'b1;
            if (index_reg == last_reg) begin
                busy_next = 1'b0;
            end
        end

        // Drop the rest of a body whose port went into reset
        if (busy_reg && target_rst) begin
            busy_next = 1'b0;
        end

        if (load && !busy_reg && !load_rst_bits[0]) begin
            busy_next   = 1'b1;
            port_next   = load_port;
            line_next   = load_line;
            layout_next = layout;
            fields_next = fields;
            corr_next   = load_corr;
            index_next  = {XW{1'b0}};
            last_next   = last_index(layout);
        end
    end

    // Form the word of the next cycle, so that m_data leaves the unit from flops
    always @(*) begin : form
        integer k;

        for (k = 0; k < 4; k = k + 1) begin
            word_next[(3-k)*BW+:BW] =
                image_word({index_next, 2'b00} + k[4:0], layout_next, fields_next, corr_next);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg <= 1'b0;
        end else begin
            busy_reg <= busy_next;
        end
    end

    // Datapath without reset, qualified by busy
    always @(posedge clk) begin
        port_reg   <= port_next;
        line_reg   <= line_next;
        layout_reg <= layout_next;
        fields_reg <= fields_next;
        corr_reg   <= corr_next;
        index_reg  <= index_next;
        last_reg   <= last_next;
        word_reg   <= word_next;
    end

endmodule
