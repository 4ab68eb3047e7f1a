// Ingress frame parser

`include "atw_defs.vh"

module atw_rx_parse #(
    parameter NUM_DOMAINS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire port_rst,

    input wire [ `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [  NUM_DOMAINS-1:0] cfg_dom_enable,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [NUM_DOMAINS*8-1:0] cfg_dom_minor_sdo,

    // Beat stream, one register after PHY RX
    input wire                   s_valid,
    input wire [`ATW_BEAT_W-1:0] s_data,
    input wire                   s_sof,
    input wire                   s_eof,
    input wire                   s_odd,
    input wire                   s_err,
    input wire                   s_rst,

    // Frame summary
    output wire                     frame_open,
    output wire                     frame_ptp,
    output wire                     frame_udp,
    output wire                     frame_in_reset,
    output wire                     frame_fcs_ok,
    output wire [             15:0] frame_ptp_bytes,
    output wire                     bad_version,
    output wire                     bad_type,
    output wire                     bad_domain,
    output wire                     bad_sdo,
    output wire                     bad_reserved,
    output wire [             15:0] msg_length,
    output wire [             15:0] msg_min_length,
    output wire [              3:0] msg_type,
    output wire [             15:0] msg_flags,
    output wire [             63:0] msg_corr,
    output wire [`ATW_PORTID_W-1:0] msg_src_id,
    output wire [             15:0] msg_seq,
    output wire [            335:0] msg_body,
    output wire [   `ATW_DOM_W-1:0] msg_dom,

    // Header known, to the TSU
    output wire                  meta_valid,
    output wire [           3:0] meta_type,
    output wire [`ATW_DOM_W-1:0] meta_dom,

    // PathTrace
    output wire                         tr_alloc_req,
    input  wire                         tr_alloc_grant,
    input  wire [`ATW_TRACE_SLOT_W-1:0] tr_alloc_slot,
    output wire                         tr_wr_valid,
    output wire [`ATW_TRACE_SLOT_W-1:0] tr_wr_slot,
    output wire [                  5:0] tr_wr_index,
    output wire [                 63:0] tr_wr_data,
    output wire                         trace_valid,
    output wire [`ATW_TRACE_SLOT_W-1:0] trace_slot,
    output wire [                  6:0] trace_length,
    output wire                         trace_overflow,
    output wire                         trace_own_id,
    output wire                         trace_drop,
    output wire                         trace_release,
    output wire [`ATW_TRACE_SLOT_W-1:0] trace_release_slot
);

    localparam BW = 15;
    localparam BODY_BEATS = 21;
    // Running the CRC over the FCS too leaves this residue on a good frame
    localparam [31:0] FCS_RESIDUE = 32'hDEBB_20E3;
    localparam [15:0] TRACE_MAX = 16'd64;

    localparam [2:0] LAYER_ETH = 3'd0;
    localparam [2:0] LAYER_IPV4 = 3'd1;
    localparam [2:0] LAYER_IPV6 = 3'd2;
    localparam [2:0] LAYER_UDP = 3'd3;
    localparam [2:0] LAYER_PTP = 3'd4;
    localparam [2:0] LAYER_OTHER = 3'd5;

    // Frame state
    reg                             open_reg;
    reg                             open_next;
    reg     [                  2:0] layer_reg;
    reg     [                  2:0] layer_next;
    reg     [               BW-1:0] beat_reg;
    reg     [               BW-1:0] beat_next;
    reg     [                  1:0] tags_reg;
    reg     [                  1:0] tags_next;
    reg     [                  4:0] ip_beats_reg;
    reg     [                  4:0] ip_beats_next;
    reg                             ptp_reg;
    reg                             ptp_next;
    reg                             udp_reg;
    reg                             udp_next;
    reg                             in_reset_reg;
    reg                             in_reset_next;
    reg                             err_reg;
    reg                             err_next;
    reg     [                 31:0] crc_reg;
    reg     [                 31:0] crc_next;
    reg     [                 15:0] ptp_bytes_reg;
    reg     [                 15:0] ptp_bytes_next;

    // Checks
    reg                             bad_version_reg;
    reg                             bad_version_next;
    reg                             bad_type_reg;
    reg                             bad_type_next;
    reg                             bad_domain_reg;
    reg                             bad_domain_next;
    reg                             bad_sdo_reg;
    reg                             bad_sdo_next;
    reg                             bad_reserved_reg;
    reg                             bad_reserved_next;
    reg     [                 15:0] min_length_reg;
    reg     [                 15:0] min_length_next;

    // Message fields
    reg     [                  3:0] type_reg;
    reg     [                  3:0] type_next;
    reg     [                  3:0] major_reg;
    reg     [                  3:0] major_next;
    reg     [                 15:0] length_reg;
    reg     [                 15:0] length_next;
    reg     [                  7:0] domain_reg;
    reg     [                  7:0] domain_next;
    reg     [                  7:0] minor_reg;
    reg     [                  7:0] minor_next;
    reg     [                 15:0] flags_reg;
    reg     [                 15:0] flags_next;
    reg     [                 63:0] corr_reg;
    reg     [                 63:0] corr_next;
    reg     [                 79:0] src_reg;
    reg     [                 79:0] src_next;
    reg     [                 15:0] seq_reg;
    reg     [                 15:0] seq_next;
    reg     [                335:0] body_reg;
    reg     [                335:0] body_next;
    reg     [       `ATW_DOM_W-1:0] dom_reg;
    reg     [       `ATW_DOM_W-1:0] dom_next;

    reg                             meta_valid_reg;
    reg                             meta_valid_next;

    // Trace state
    reg                             alloc_req_reg;
    reg                             alloc_req_next;
    reg                             alloc_wait_reg;
    reg                             orphan_reg;
    reg                             orphan_next;
    reg                             answered_reg;
    reg                             answered_next;
    reg                             release_next;
    reg                             trace_valid_reg;
    reg                             trace_valid_next;
    reg     [`ATW_TRACE_SLOT_W-1:0] trace_slot_reg;
    reg     [`ATW_TRACE_SLOT_W-1:0] trace_slot_next;
    reg     [                  6:0] trace_length_reg;
    reg     [                  6:0] trace_length_next;
    reg                             trace_overflow_reg;
    reg                             trace_overflow_next;
    reg                             trace_own_reg;
    reg                             trace_own_next;
    reg                             tlv_ok_reg;
    reg                             tlv_ok_next;
    reg     [                 15:0] tlv_length_reg;
    reg     [                 15:0] tlv_length_next;
    reg     [                 47:0] entry_reg;
    reg     [                 47:0] entry_next;
    reg                             wr_valid_reg;
    reg                             wr_valid_next;
    reg     [                  5:0] wr_index_reg;
    reg     [                  5:0] wr_index_next;
    reg     [                 63:0] wr_data_reg;
    reg     [                 63:0] wr_data_next;
    reg                             trace_drop_reg;
    reg                             trace_drop_next;

    wire                            in_frame = s_valid && (s_sof || open_reg);
    wire    [                 31:0] crc_step;
    wire    [               BW-1:0] j = s_sof ? {BW{1'b0}} : beat_reg;
    wire    [                 16:0] beat_end = {1'b0, j, 1'b0} + 17'd2;
    wire    [                 63:0] entry_word = {entry_reg, s_data};
    wire    [               BW-1:0] entry_index = (j - 15'd34) >> 2;

    reg                             type_known;
    reg     [                 15:0] type_min_length;
    reg                             dom_found;
    reg     [       `ATW_DOM_W-1:0] dom_found_index;
    reg                             is_pdelay;
    integer                         d;
    integer                         k;

    atw_crc32_16 u_crc (
        .crc_in  (s_sof ? 32'hFFFF_FFFF : crc_reg),
        .data    (s_data),
        .one_byte(s_eof && s_odd),
        .crc_out (crc_step)
    );

    // Classify the type byte of the current beat
    always @(*) begin
        type_known      = 1'b1;
        type_min_length = `ATW_LEN_HEADER;
        case (s_data[11:8])
            `ATW_MSG_SYNC: type_min_length = `ATW_LEN_SYNC_2STEP;
            `ATW_MSG_FOLLOW_UP: type_min_length = `ATW_LEN_FOLLOW_UP;
            `ATW_MSG_PDELAY_REQ, `ATW_MSG_PDELAY_RESP, `ATW_MSG_PDELAY_RFU:
            type_min_length = `ATW_LEN_PDELAY;
            `ATW_MSG_ANNOUNCE: type_min_length = `ATW_LEN_ANNOUNCE;
            `ATW_MSG_SIGNALING: type_min_length = `ATW_LEN_SIGNALING;
            `ATW_MSG_DELAY_REQ: begin
                type_min_length = `ATW_LEN_SYNC_2STEP;
                type_known      = (layer_reg == LAYER_PTP) && udp_reg;
            end
            `ATW_MSG_DELAY_RESP: begin
                type_min_length = `ATW_LEN_PDELAY;
                type_known      = (layer_reg == LAYER_PTP) && udp_reg;
            end
            default: type_known = 1'b0;
        endcase
    end

    // Match the domain table
    always @(*) begin
        is_pdelay = (type_reg == `ATW_MSG_PDELAY_REQ) || (type_reg == `ATW_MSG_PDELAY_RESP) ||
                    (type_reg == `ATW_MSG_PDELAY_RFU);
        dom_found = 1'b0;
        dom_found_index = {`ATW_DOM_W{1'b0}};
        for (d = NUM_DOMAINS - 1; d >= 0; d = d - 1) begin
            if (cfg_dom_enable[d] && cfg_dom_number[d*8+:8] == s_data[15:8]) begin
                dom_found       = 1'b1;
                dom_found_index = d[`ATW_DOM_W-1:0];
            end
        end
    end

    // Parse one beat
    always @(*) begin
        open_next           = open_reg;
        layer_next          = layer_reg;
        beat_next           = beat_reg;
        tags_next           = tags_reg;
        ip_beats_next       = ip_beats_reg;
        ptp_next            = ptp_reg;
        udp_next            = udp_reg;
        in_reset_next       = in_reset_reg | port_rst;
        err_next            = err_reg;
        crc_next            = crc_reg;
        ptp_bytes_next      = ptp_bytes_reg;
        bad_version_next    = bad_version_reg;
        bad_type_next       = bad_type_reg;
        bad_domain_next     = bad_domain_reg;
        bad_sdo_next        = bad_sdo_reg;
        bad_reserved_next   = bad_reserved_reg;
        min_length_next     = min_length_reg;
        type_next           = type_reg;
        major_next          = major_reg;
        length_next         = length_reg;
        domain_next         = domain_reg;
        minor_next          = minor_reg;
        flags_next          = flags_reg;
        corr_next           = corr_reg;
        src_next            = src_reg;
        seq_next            = seq_reg;
        body_next           = body_reg;
        dom_next            = dom_reg;
        meta_valid_next     = 1'b0;
        alloc_req_next      = 1'b0;
        trace_valid_next    = trace_valid_reg;
        trace_slot_next     = trace_slot_reg;
        trace_length_next   = trace_length_reg;
        trace_overflow_next = trace_overflow_reg;
        trace_own_next      = trace_own_reg;
        tlv_ok_next         = tlv_ok_reg;
        tlv_length_next     = tlv_length_reg;
        entry_next          = entry_reg;
        wr_valid_next       = 1'b0;
        wr_index_next       = wr_index_reg;
        wr_data_next        = wr_data_reg;
        trace_drop_next     = 1'b0;
        orphan_next         = 1'b0;
        release_next        = 1'b0;

        // Note a frame that ends before its slot answer arrives
        if (alloc_req_reg && in_frame && (s_eof || s_sof)) begin
            orphan_next = 1'b1;
        end

        // Take the slot answer in the request cycle or the one after
        answered_next = alloc_req_reg && tr_alloc_grant;
        if (tr_alloc_grant && (alloc_req_reg || (alloc_wait_reg && !answered_reg))) begin
            if ((alloc_wait_reg && orphan_reg) || (in_frame && s_sof)) begin
                release_next = 1'b1;
            end else begin
                trace_valid_next = 1'b1;
                trace_slot_next  = tr_alloc_slot;
            end
        end
        if (alloc_wait_reg && !answered_reg && !tr_alloc_grant) begin
            trace_drop_next = 1'b1;
        end

        // Start a frame
        if (in_frame && s_sof) begin
            layer_next          = LAYER_ETH;
            beat_next           = {BW{1'b0}};
            tags_next           = 2'd0;
            ip_beats_next       = 5'd0;
            ptp_next            = 1'b0;
            udp_next            = 1'b0;
            in_reset_next       = s_rst | port_rst;
            err_next            = 1'b0;
            ptp_bytes_next      = 16'd0;
            bad_version_next    = 1'b0;
            bad_type_next       = 1'b0;
            bad_domain_next     = 1'b0;
            bad_sdo_next        = 1'b0;
            bad_reserved_next   = 1'b0;
            min_length_next     = `ATW_LEN_HEADER;
            trace_valid_next    = 1'b0;
            trace_slot_next     = {`ATW_TRACE_SLOT_W{1'b0}};
            trace_length_next   = 7'd0;
            trace_overflow_next = 1'b0;
            trace_own_next      = 1'b0;
            tlv_ok_next         = 1'b0;
            tlv_length_next     = 16'd0;
        end

        if (in_frame) begin
            open_next  = !s_eof;
            crc_next   = crc_step;
            entry_next = {entry_reg[31:0], s_data};
            if (s_eof) begin
                err_next = s_err;
            end

            // Step through the headers
            if (beat_next != {BW{1'b1}}) begin
                beat_next = beat_next + 1'b1;
            end
            case (layer_next)
                LAYER_ETH: begin
                    if (j == {{(BW - 3) {1'b0}}, tags_next, 1'b0} + 15'd6) begin
                        if (s_data != `ATW_ETHERTYPE_VLAN && s_data != `ATW_ETHERTYPE_QINQ) begin
                            beat_next = {BW{1'b0}};
                        end
                        if ((s_data == `ATW_ETHERTYPE_VLAN || s_data == `ATW_ETHERTYPE_QINQ) &&
                            tags_next != 2'd2) begin
                            tags_next = tags_next + 1'b1;
                        end else if (s_data == `ATW_ETHERTYPE_PTP) begin
                            layer_next = LAYER_PTP;
                            ptp_next   = 1'b1;
                        end else if (s_data == `ATW_ETHERTYPE_IPV4) begin
                            layer_next = LAYER_IPV4;
                        end else if (s_data == `ATW_ETHERTYPE_IPV6) begin
                            layer_next = LAYER_IPV6;
                        end else begin
                            layer_next = LAYER_OTHER;
                        end
                    end
                end

                LAYER_IPV4: begin
                    if (j == 15'd0) begin
                        ip_beats_next = {s_data[11:8], 1'b0};
                        if (s_data[15:12] != 4'd4 || s_data[11:8] < 4'd5) begin
                            layer_next = LAYER_OTHER;
                        end
                    end
                    if (j == 15'd3 && (s_data[13] || s_data[12:0] != 13'd0)) begin
                        layer_next = LAYER_OTHER;
                    end
                    if (j == 15'd4 && s_data[7:0] != 8'd17) begin
                        layer_next = LAYER_OTHER;
                    end
                    if (layer_next == LAYER_IPV4 && j == {10'd0, ip_beats_next} - 15'd1) begin
                        layer_next = LAYER_UDP;
                        beat_next  = {BW{1'b0}};
                    end
                end

                LAYER_IPV6: begin
                    if (j == 15'd0 && s_data[15:12] != 4'd6) begin
                        layer_next = LAYER_OTHER;
                    end
                    if (j == 15'd3 && s_data[15:8] != 8'd17) begin
                        layer_next = LAYER_OTHER;
                    end
                    if (layer_next == LAYER_IPV6 && j == 15'd19) begin
                        layer_next = LAYER_UDP;
                        beat_next  = {BW{1'b0}};
                    end
                end

                LAYER_UDP: begin
                    if (j == 15'd1) begin
                        if (s_data == `ATW_UDP_EVENT || s_data == `ATW_UDP_GENERAL) begin
                            ptp_next = 1'b1;
                            udp_next = 1'b1;
                        end else begin
                            layer_next = LAYER_OTHER;
                        end
                    end
                    if (j == 15'd3 && layer_next == LAYER_UDP) begin
                        layer_next = LAYER_PTP;
                        beat_next  = {BW{1'b0}};
                    end
                end

                LAYER_PTP: begin
                    if (s_eof && s_odd) begin
                        ptp_bytes_next = ptp_bytes_next + 16'd1;
                    end else begin
                        ptp_bytes_next = ptp_bytes_next + 16'd2;
                    end
                    if (ptp_bytes_next < ptp_bytes_reg) begin
                        ptp_bytes_next = 16'hFFFF;
                    end

                    // Clear the message fields at the first header beat, not
                    // at sof, so the descriptor words of the last frame
                    // that are still being written keep their fields
                    if (j == {BW{1'b0}}) begin
                        type_next   = 4'd0;
                        major_next  = 4'd0;
                        length_next = 16'd0;
                        domain_next = 8'd0;
                        minor_next  = 8'd0;
                        flags_next  = 16'd0;
                        corr_next   = 64'd0;
                        src_next    = 80'd0;
                        seq_next    = 16'd0;
                        body_next   = 336'd0;
                        dom_next    = {`ATW_DOM_W{1'b0}};
                    end

                    // Common header
                    case (j)
                        15'd0: begin
                            major_next = s_data[15:12];
                            type_next = s_data[11:8];
                            bad_version_next = (s_data[3:0] != `ATW_VERSION_PTP);
                            bad_type_next = !type_known;
                            min_length_next = type_min_length;
                            alloc_req_next = !udp_reg && !in_reset_next && !s_eof &&
                                             (s_data[11:8] == `ATW_MSG_ANNOUNCE);
                        end
                        15'd1: length_next = s_data;
                        15'd2: begin
                            domain_next     = s_data[15:8];
                            minor_next      = s_data[7:0];
                            meta_valid_next = 1'b1;
                            if (major_reg == `ATW_SDO_CMLDS && is_pdelay) begin
                                dom_next        = {`ATW_DOM_W{1'b0}};
                                bad_domain_next = (s_data[15:8] != 8'd0);
                                bad_sdo_next    = (s_data[7:0] != 8'd0);
                            end else begin
                                dom_next = dom_found_index;
                                bad_domain_next = !dom_found;
                                bad_sdo_next = dom_found &&
                                    (cfg_dom_major_sdo[dom_found_index*4 +: 4] != major_reg ||
                                     cfg_dom_minor_sdo[dom_found_index*8 +: 8] != s_data[7:0]);
                            end
                        end
                        15'd3: flags_next = s_data;
                        15'd4, 15'd5, 15'd6, 15'd7: corr_next = {corr_reg[47:0], s_data};
                        15'd8, 15'd9: begin
                            if (s_data != 16'd0) begin
                                bad_reserved_next = 1'b1;
                            end
                        end
                        15'd10, 15'd11, 15'd12, 15'd13, 15'd14: src_next = {src_reg[63:0], s_data};
                        15'd15: seq_next = s_data;
                        default: ;
                    endcase

                    // Body bytes 34 to 75 inside messageLength
                    for (k = 0; k < BODY_BEATS; k = k + 1) begin
                        if (j == 15'd17 + k[BW-1:0] && beat_end <= {1'b0, length_reg}) begin
                            body_next[335-16*k-:16] = s_data;
                        end
                    end

                    // Reserved body fields
                    if (type_reg == `ATW_MSG_PDELAY_REQ && j >= 15'd17 && j <= 15'd26 &&
                        s_data != 16'd0) begin
                        bad_reserved_next = 1'b1;
                    end
                    if (type_reg == `ATW_MSG_ANNOUNCE &&
                        ((j >= 15'd17 && j <= 15'd21 && s_data != 16'd0) ||
                         (j == 15'd23 && s_data[15:8] != 8'd0))) begin
                        bad_reserved_next = 1'b1;
                    end

                    // PathTrace TLV
                    if (type_reg == `ATW_MSG_ANNOUNCE && !udp_reg) begin
                        if (j == 15'd32) begin
                            tlv_ok_next = (s_data == `ATW_TLV_PATH_TRACE);
                        end
                        if (j == 15'd33) begin
                            tlv_length_next = s_data;
                        end
                        if (tlv_ok_reg && j >= 15'd37 && j[1:0] == 2'b01 &&
                            beat_end <= {1'b0, length_reg} &&
                            beat_end <= {1'b0, tlv_length_reg} + 17'd68) begin
                            if (entry_index < TRACE_MAX[BW-1:0]) begin
                                trace_length_next = entry_index[6:0] + 7'd1;
                                wr_valid_next     = trace_valid_reg && !in_reset_next;
                                wr_index_next     = entry_index[5:0];
                                wr_data_next      = entry_word;
                            end else begin
                                trace_overflow_next = 1'b1;
                            end
                            if (entry_word == cfg_clock_id) begin
                                trace_own_next = 1'b1;
                            end
                        end
                    end
                end

                default: ;
            endcase
        end

        // Drop the slot at a port reset. The store frees every parser slot
        // itself, and a later grant may already hold it, so no release or done
        // may name it afterwards.
        if (port_rst) begin
            trace_valid_next = 1'b0;
            release_next     = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            open_reg           <= 1'b0;
            layer_reg          <= LAYER_OTHER;
            beat_reg           <= {BW{1'b0}};
            tags_reg           <= 2'd0;
            ip_beats_reg       <= 5'd0;
            ptp_reg            <= 1'b0;
            udp_reg            <= 1'b0;
            in_reset_reg       <= 1'b0;
            err_reg            <= 1'b0;
            crc_reg            <= 32'd0;
            ptp_bytes_reg      <= 16'd0;
            bad_version_reg    <= 1'b0;
            bad_type_reg       <= 1'b0;
            bad_domain_reg     <= 1'b0;
            bad_sdo_reg        <= 1'b0;
            bad_reserved_reg   <= 1'b0;
            min_length_reg     <= 16'd0;
            type_reg           <= 4'd0;
            major_reg          <= 4'd0;
            length_reg         <= 16'd0;
            domain_reg         <= 8'd0;
            minor_reg          <= 8'd0;
            flags_reg          <= 16'd0;
            corr_reg           <= 64'd0;
            src_reg            <= 80'd0;
            seq_reg            <= 16'd0;
            body_reg           <= 336'd0;
            dom_reg            <= {`ATW_DOM_W{1'b0}};
            meta_valid_reg     <= 1'b0;
            alloc_req_reg      <= 1'b0;
            alloc_wait_reg     <= 1'b0;
            orphan_reg         <= 1'b0;
            answered_reg       <= 1'b0;
            trace_valid_reg    <= 1'b0;
            trace_slot_reg     <= {`ATW_TRACE_SLOT_W{1'b0}};
            trace_length_reg   <= 7'd0;
            trace_overflow_reg <= 1'b0;
            trace_own_reg      <= 1'b0;
            tlv_ok_reg         <= 1'b0;
            tlv_length_reg     <= 16'd0;
            entry_reg          <= 48'd0;
            wr_valid_reg       <= 1'b0;
            wr_index_reg       <= 6'd0;
            wr_data_reg        <= 64'd0;
            trace_drop_reg     <= 1'b0;
        end else begin
            open_reg           <= open_next;
            layer_reg          <= layer_next;
            beat_reg           <= beat_next;
            tags_reg           <= tags_next;
            ip_beats_reg       <= ip_beats_next;
            ptp_reg            <= ptp_next;
            udp_reg            <= udp_next;
            in_reset_reg       <= in_reset_next;
            err_reg            <= err_next;
            crc_reg            <= crc_next;
            ptp_bytes_reg      <= ptp_bytes_next;
            bad_version_reg    <= bad_version_next;
            bad_type_reg       <= bad_type_next;
            bad_domain_reg     <= bad_domain_next;
            bad_sdo_reg        <= bad_sdo_next;
            bad_reserved_reg   <= bad_reserved_next;
            min_length_reg     <= min_length_next;
            type_reg           <= type_next;
            major_reg          <= major_next;
            length_reg         <= length_next;
            domain_reg         <= domain_next;
            minor_reg          <= minor_next;
            flags_reg          <= flags_next;
            corr_reg           <= corr_next;
            src_reg            <= src_next;
            seq_reg            <= seq_next;
            body_reg           <= body_next;
            dom_reg            <= dom_next;
            meta_valid_reg     <= meta_valid_next;
            alloc_req_reg      <= alloc_req_next;
            alloc_wait_reg     <= alloc_req_reg;
            orphan_reg         <= orphan_next;
            answered_reg       <= answered_next;
            trace_valid_reg    <= trace_valid_next;
            trace_slot_reg     <= trace_slot_next;
            trace_length_reg   <= trace_length_next;
            trace_overflow_reg <= trace_overflow_next;
            trace_own_reg      <= trace_own_next;
            tlv_ok_reg         <= tlv_ok_next;
            tlv_length_reg     <= tlv_length_next;
            entry_reg          <= entry_next;
            wr_valid_reg       <= wr_valid_next;
            wr_index_reg       <= wr_index_next;
            wr_data_reg        <= wr_data_next;
            trace_drop_reg     <= trace_drop_next;
        end
    end

    assign frame_open         = open_reg;
    assign frame_ptp          = ptp_reg;
    assign frame_udp          = udp_reg;
    assign frame_in_reset     = in_reset_reg;
    assign frame_fcs_ok       = !err_reg && (crc_reg == FCS_RESIDUE);
    assign frame_ptp_bytes    = ptp_bytes_reg;
    assign bad_version        = bad_version_reg;
    assign bad_type           = bad_type_reg;
    assign bad_domain         = bad_domain_reg;
    assign bad_sdo            = bad_sdo_reg;
    assign bad_reserved       = bad_reserved_reg;
    assign msg_length         = length_reg;
    assign msg_min_length     = min_length_reg;
    assign msg_type           = type_reg;
    assign msg_flags          = flags_reg;
    assign msg_corr           = corr_reg;
    assign msg_src_id         = src_reg;
    assign msg_seq            = seq_reg;
    assign msg_body           = body_reg;
    assign msg_dom            = dom_reg;

    assign meta_valid         = meta_valid_reg;
    assign meta_type          = type_reg;
    assign meta_dom           = dom_reg;

    assign tr_alloc_req       = alloc_req_reg;
    assign tr_wr_valid        = wr_valid_reg;
    assign tr_wr_slot         = trace_slot_reg;
    assign tr_wr_index        = wr_index_reg;
    assign tr_wr_data         = wr_data_reg;
    assign trace_valid        = trace_valid_reg && !port_rst;
    assign trace_slot         = trace_slot_reg;
    assign trace_length       = trace_length_reg;
    assign trace_overflow     = trace_overflow_reg;
    assign trace_own_id       = trace_own_reg;
    assign trace_drop         = trace_drop_reg;

    // Free a slot granted to a frame that has already ended
    assign trace_release      = release_next;
    assign trace_release_slot = tr_alloc_slot;

endmodule
