// Egress frame editor

`include "atw_defs.vh"

module atw_edit #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`ATW_PORT_W-1:0] port_index,
    input wire                   port_rst,
    input wire                   port_speed,
    input wire [`ATW_TIME_W-1:0] local_time,

    input wire [            NUM_DOMAINS-1:0] cfg_dom_enable,
    input wire [          NUM_DOMAINS*8-1:0] cfg_dom_number,
    input wire [          NUM_DOMAINS*4-1:0] cfg_dom_major_sdo,
    input wire [NUM_DOMAINS*`ATW_RATE_W-1:0] dom_rate_ratio,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input  wire                    s_valid,
    input  wire [ `ATW_BEAT_W-1:0] s_data,
    input  wire                    s_sof,
    input  wire                    s_eof,
    input  wire                    s_odd,
    input  wire                    s_err,
    output wire                    s_ready,
    input  wire                    s_local,
    input  wire [`ATW_TXREQ_W-1:0] s_req,
    input  wire                    s_transit,
    input  wire [   `ATW_TS_W-1:0] s_ts,
    input  wire [ `ATW_PORT_W-1:0] s_in_port,
    input  wire                    s_sw_req,
    input  wire [            15:0] s_sw_tag,

    output wire                    m_phy_tx_valid,
    output wire [ `ATW_BEAT_W-1:0] m_phy_tx_data,
    output wire                    m_phy_tx_sof,
    output wire                    m_phy_tx_eof,
    output wire                    m_phy_tx_odd,
    output wire                    m_phy_tx_err,
    input  wire                    m_phy_tx_ready,
    input  wire                    m_phy_tx_phase_valid,
    input  wire [`ATW_PHASE_W-1:0] m_phy_tx_phase,

    output wire                     tx_sof,
    output wire [`ATW_HANDLE_W-1:0] tx_handle,
    output wire [             15:0] tx_seq,
    output wire [   `ATW_DOM_W-1:0] tx_dom,
    output wire [ `ATW_EPOCH_W-1:0] tx_dom_epoch,
    output wire                     tx_rec_req,
    output wire                     tx_sw_req,
    output wire [             15:0] tx_sw_tag,
    input  wire                     tx_ts_valid,
    input  wire [    `ATW_TS_W-1:0] tx_ts_local,
    input  wire [    `ATW_TS_W-1:0] tx_ts_dom,

    input wire [NUM_PORTS*`ATW_IVL_W-1:0] link_delay,

    output wire                        mul_req_valid,
    input  wire                        mul_req_ready,
    output wire [    `ATW_MUL_A_W-1:0] mul_req_a,
    output wire [    `ATW_MUL_B_W-1:0] mul_req_b,
    output wire [`ATW_ARITH_TAG_W-1:0] mul_req_tag,
    input  wire                        mul_rsp_valid,
    input  wire [    `ATW_MUL_P_W-1:0] mul_rsp_product,
    input  wire [`ATW_ARITH_TAG_W-1:0] mul_rsp_tag
);

    localparam BW = `ATW_BEAT_W;
    localparam IW = `ATW_IVL_W;
    localparam PW = `ATW_PORT_W;
    localparam RW = `ATW_RATE_W;

    // A transit product is asked for at the domainNumber beat, three beats behind the
    // UDP checksum, and needs MUL_WAIT + 11 beats of line. One beat more is kept.
    localparam MUL_WAIT = `ATW_MUL_EDIT0 + NUM_PORTS - 1;
    localparam LINE_DEPTH = (MUL_WAIT + 12 > 18) ? MUL_WAIT + 12 : 18;
    localparam EDIT_STAGE = LINE_DEPTH - 2;
    localparam OUT_STAGE = LINE_DEPTH - 1;

    localparam INDEX_W = 14;
    localparam LEN_W = INDEX_W + 1;
    localparam PLANS = 2;

    localparam [INDEX_W-1:0] INDEX_MAX = {INDEX_W{1'b1}};
    localparam [LEN_W-1:0] LEN_TWO = 2;
    localparam [LEN_W-1:0] LEN_FOUR = 4;
    localparam [LEN_W-1:0] LEN_MIN = 8;
    localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;
    localparam [31:0] CRC_RESIDUE = 32'hDEBB_20E3;
    localparam [31:0] FCS_CORRUPT = 32'h0000_0001;

    // Parser states
    localparam [2:0] PS_ETH = 3'd0;
    localparam [2:0] PS_IP4 = 3'd1;
    localparam [2:0] PS_IP6 = 3'd2;
    localparam [2:0] PS_PTP = 3'd3;
    localparam [2:0] PS_DONE = 3'd4;

    integer                           i;
    integer                           k;

    /* verilator lint_off UNUSEDSIGNAL */
    wire                              unused_inputs = (^s_req) ^ (^tx_ts_local);
    /* verilator lint_on UNUSEDSIGNAL */

    // Input side
    reg                               in_frame_reg;
    reg                               in_frame_next;
    reg     [            INDEX_W-1:0] in_beat_reg;
    reg     [            INDEX_W-1:0] in_beat_next;
    reg     [                   31:0] in_crc_reg;
    reg     [                   31:0] in_crc_next;
    reg     [                    2:0] parse_reg;
    reg     [                    2:0] parse_next;
    reg     [                    3:0] et_beat_reg;
    reg     [                    3:0] et_beat_next;
    reg     [                    1:0] tags_reg;
    reg     [                    1:0] tags_next;
    reg     [                    5:0] l3_beat_reg;
    reg     [                    5:0] l3_beat_next;
    reg                               udp_reg;
    reg                               udp_next;
    reg                               in_ptr_reg;
    reg                               in_ptr_next;
    reg                               plan_transit_reg;
    reg                               plan_transit_next;
    reg     [                    3:0] in_sdo_reg;
    reg     [                    3:0] in_sdo_next;
    reg     [                    1:0] plan_count_reg;
    reg     [                    1:0] plan_count_next;

    // Frame plans, one per frame in the line
    reg     [              PLANS-1:0] plan_edit_reg;
    reg     [              PLANS-1:0] plan_edit_next;
    reg     [              PLANS-1:0] plan_link_reg;
    reg     [              PLANS-1:0] plan_link_next;
    reg     [              PLANS-1:0] plan_cks_reg;
    reg     [              PLANS-1:0] plan_cks_next;
    reg     [            PLANS*6-1:0] plan_ptp_reg;
    reg     [            PLANS*6-1:0] plan_ptp_next;
    reg     [           PLANS*16-1:0] plan_hc_reg;
    reg     [           PLANS*16-1:0] plan_hc_next;
    reg     [           PLANS*IW-1:0] plan_corr_reg;
    reg     [           PLANS*IW-1:0] plan_corr_next;
    reg     [              PLANS-1:0] plan_seen_reg;
    reg     [              PLANS-1:0] plan_seen_next;
    reg     [        PLANS*LEN_W-1:0] plan_len_reg;
    reg     [        PLANS*LEN_W-1:0] plan_len_next;
    reg     [              PLANS-1:0] plan_fcs_bad_reg;
    reg     [              PLANS-1:0] plan_fcs_bad_next;
    reg     [              PLANS-1:0] plan_local_reg;
    reg     [              PLANS-1:0] plan_local_next;
    reg     [              PLANS-1:0] plan_origin_reg;
    reg     [              PLANS-1:0] plan_origin_next;
    reg     [           PLANS*PW-1:0] plan_port_reg;
    reg     [           PLANS*PW-1:0] plan_port_next;
    reg     [              PLANS-1:0] plan_sw_req_reg;
    reg     [              PLANS-1:0] plan_sw_req_next;
    reg     [           PLANS*16-1:0] plan_sw_tag_reg;
    reg     [           PLANS*16-1:0] plan_sw_tag_next;
    reg     [PLANS*`ATW_HANDLE_W-1:0] plan_handle_reg;
    reg     [PLANS*`ATW_HANDLE_W-1:0] plan_handle_next;
    reg     [           PLANS*16-1:0] plan_seq_reg;
    reg     [           PLANS*16-1:0] plan_seq_next;
    reg     [   PLANS*`ATW_DOM_W-1:0] plan_dom_reg;
    reg     [   PLANS*`ATW_DOM_W-1:0] plan_dom_next;
    reg     [ PLANS*`ATW_EPOCH_W-1:0] plan_epoch_reg;
    reg     [ PLANS*`ATW_EPOCH_W-1:0] plan_epoch_next;
    reg     [              PLANS-1:0] plan_rec_reg;
    reg     [              PLANS-1:0] plan_rec_next;

    // Delay line
    reg     [         LINE_DEPTH-1:0] line_valid_reg;
    reg     [         LINE_DEPTH-1:0] line_valid_next;
    reg     [      LINE_DEPTH*BW-1:0] line_data_reg;
    reg     [      LINE_DEPTH*BW-1:0] line_data_next;
    reg     [         LINE_DEPTH-1:0] line_sof_reg;
    reg     [         LINE_DEPTH-1:0] line_sof_next;
    reg     [         LINE_DEPTH-1:0] line_eof_reg;
    reg     [         LINE_DEPTH-1:0] line_eof_next;
    reg     [         LINE_DEPTH-1:0] line_odd_reg;
    reg     [         LINE_DEPTH-1:0] line_odd_next;
    reg     [         LINE_DEPTH-1:0] line_err_reg;
    reg     [         LINE_DEPTH-1:0] line_err_next;
    reg                               abort_reg;
    reg                               abort_next;
    reg                               phy_open_reg;
    reg                               phy_open_next;

    // Edit stage
    reg                               edit_ptr_reg;
    reg                               edit_ptr_next;
    reg     [            INDEX_W-1:0] edit_beat_reg;
    reg     [            INDEX_W-1:0] edit_beat_next;
    reg     [                   31:0] out_crc_reg;
    reg     [                   31:0] out_crc_next;
    reg                               corr_on_reg;
    reg                               corr_on_next;
    reg                               cks_done_reg;
    reg                               cks_done_next;
    reg                               cks_missed_reg;
    reg                               cks_missed_next;

    wire    [                    1:0] tc_cfg;
    wire                              edited_event;
    wire                              skipped_event;
    wire                              csum_event;

    // Field arithmetic of the frame at the edit stage
    /* verilator lint_off UNUSEDSIGNAL */
    wire                              edit_bad;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                              origin_valid_reg;
    wire    [         `ATW_WTS_W-1:0] origin_reg;
    wire                              head_run_ok;
    wire    [                 IW-1:0] head_run;
    wire                              head_prod_ready;
    wire    [   `ATW_EDIT_PROD_W-1:0] head_prod;
    wire    [   `ATW_EDIT_PROD_W-1:0] head_acc;
    wire                              phase_done;
    wire    [       `ATW_PHASE_W-1:0] phase_used;
    wire                              new_valid_reg;
    wire    [                 IW-1:0] new_corr_reg;
    wire                              cks_valid_reg;
    wire    [                   15:0] cks_new_reg;

    // TSU sideband of the frame in the output register
    reg     [      `ATW_HANDLE_W-1:0] tx_handle_reg;
    reg     [      `ATW_HANDLE_W-1:0] tx_handle_next;
    reg     [                   15:0] tx_seq_reg;
    reg     [                   15:0] tx_seq_next;
    reg     [         `ATW_DOM_W-1:0] tx_dom_reg;
    reg     [         `ATW_DOM_W-1:0] tx_dom_next;
    reg     [       `ATW_EPOCH_W-1:0] tx_epoch_reg;
    reg     [       `ATW_EPOCH_W-1:0] tx_epoch_next;
    reg                               tx_rec_reg;
    reg                               tx_rec_next;
    reg                               tx_sw_req_reg;
    reg                               tx_sw_req_next;
    reg     [                   15:0] tx_sw_tag_reg;
    reg     [                   15:0] tx_sw_tag_next;

    // Combinational helpers
    wire                              line_rst = port_rst || !rst_n;
    wire                              advance = m_phy_tx_ready && !line_rst;
    wire                              in_accept = s_valid && s_ready;
    wire                              gap_due = line_valid_reg[0] && line_eof_reg[0];
    wire    [            INDEX_W-1:0] in_index = s_sof ? {INDEX_W{1'b0}} : in_beat_reg;
    wire    [                   31:0] in_crc_out;

    wire                              e_valid = line_valid_reg[EDIT_STAGE];
    wire    [                 BW-1:0] e_data = line_data_reg[EDIT_STAGE*BW+:BW];
    wire                              e_sof = line_sof_reg[EDIT_STAGE];
    wire                              e_eof = line_eof_reg[EDIT_STAGE];
    wire                              e_move = advance && e_valid;
    wire    [            INDEX_W-1:0] e_index = e_sof ? {INDEX_W{1'b0}} : edit_beat_reg;
    wire                              out_take = m_phy_tx_valid && m_phy_tx_ready;

    wire                              p_edit = plan_edit_reg[edit_ptr_reg];
    wire                              p_link = plan_link_reg[edit_ptr_reg];
    wire                              p_cks = plan_cks_reg[edit_ptr_reg];
    wire    [                    5:0] p_ptp = plan_ptp_reg[edit_ptr_reg*6+:6];
    wire    [                   15:0] p_hc = plan_hc_reg[edit_ptr_reg*16+:16];
    wire    [                 IW-1:0] p_corr = plan_corr_reg[edit_ptr_reg*IW+:IW];
    wire                              p_seen = plan_seen_reg[edit_ptr_reg];
    wire    [              LEN_W-1:0] p_len = plan_len_reg[edit_ptr_reg*LEN_W+:LEN_W];
    wire                              p_fcs_bad = plan_fcs_bad_reg[edit_ptr_reg];
    wire                              p_local = plan_local_reg[edit_ptr_reg];
    wire                              p_origin = plan_origin_reg[edit_ptr_reg];
    wire    [                 PW-1:0] p_port = plan_port_reg[edit_ptr_reg*PW+:PW];

    reg     [                 IW-1:0] p_link_delay;
    reg     [                 BW-1:0] edit_data;
    reg     [                 BW-1:0] e_out_data;
    reg                               crc_one_byte;
    wire    [                   31:0] out_crc_in = e_sof ? CRC_INIT : out_crc_reg;
    wire    [                   31:0] out_crc_out;
    reg                               cks_beat;
    reg     [                    1:0] corr_word;
    reg                               origin_beat;
    reg     [                    2:0] origin_word;
    reg                               arm_valid;
    reg     [                 RW-1:0] arm_rate;
    reg                               one_step;
    reg     [                 RW-1:0] dom_rate;
    reg                               dom_found;
    reg                               corr_beat;
    reg                               corr_go;
    reg                               regen;
    reg     [              LEN_W-1:0] byte_pos;
    reg     [              LEN_W-1:0] fcs_pos;
    reg     [                   31:0] fcs_value;
    reg     [                   31:0] fcs_final;
    reg     [                    1:0] fcs_byte;
    reg                               open_after;

    atw_crc32_16 u_in_crc (
        .crc_in  (s_sof ? CRC_INIT : in_crc_reg),
        .data    (s_data),
        .one_byte(s_eof && s_odd),
        .crc_out (in_crc_out)
    );

    atw_crc32_16 u_out_crc (
        .crc_in  (out_crc_in),
        .data    (edit_data),
        .one_byte(crc_one_byte),
        .crc_out (out_crc_out)
    );

    // Hold a new frame back while both plans are in use. The beat after an eof is refused for
    // one advancing cycle, so an empty slot follows every eof down the line even when the mux
    // spent its idle cycle in a stall.
    assign s_ready = advance && !abort_reg && !gap_due &&
        (in_frame_reg || (plan_count_reg != PLANS[1:0]));

    assign m_phy_tx_valid = line_valid_reg[OUT_STAGE];
    assign m_phy_tx_data = line_data_reg[OUT_STAGE*BW+:BW];
    assign m_phy_tx_sof = line_sof_reg[OUT_STAGE];
    assign m_phy_tx_eof = line_eof_reg[OUT_STAGE];
    assign m_phy_tx_odd = line_odd_reg[OUT_STAGE];
    assign m_phy_tx_err = line_err_reg[OUT_STAGE];

    assign tx_sof = out_take && m_phy_tx_sof && !line_rst && !abort_reg;
    assign tx_handle = tx_handle_reg;
    assign tx_seq = tx_seq_reg;
    assign tx_dom = tx_dom_reg;
    assign tx_dom_epoch = tx_epoch_reg;
    assign tx_rec_req = tx_rec_reg;
    assign tx_sw_req = tx_sw_req_reg;
    assign tx_sw_tag = tx_sw_tag_reg;


    // Select the ingress port link delay
    always @(*) begin
        p_link_delay = link_delay[0+:IW];
        for (i = 1; i < NUM_PORTS; i = i + 1) begin
            if (p_port == i[PW-1:0]) begin
                p_link_delay = link_delay[i*IW+:IW];
            end
        end
    end

    // Input parser and plan writes
    always @(*) begin
        in_frame_next = in_frame_reg;
        in_beat_next = in_beat_reg;
        in_crc_next = in_crc_reg;
        parse_next = parse_reg;
        et_beat_next = et_beat_reg;
        tags_next = tags_reg;
        l3_beat_next = l3_beat_reg;
        udp_next = udp_reg;
        in_ptr_next = in_ptr_reg;
        plan_edit_next = plan_edit_reg;
        plan_link_next = plan_link_reg;
        plan_cks_next = plan_cks_reg;
        plan_ptp_next = plan_ptp_reg;
        plan_hc_next = plan_hc_reg;
        plan_corr_next = plan_corr_reg;
        plan_seen_next = plan_seen_reg;
        plan_len_next = plan_len_reg;
        plan_fcs_bad_next = plan_fcs_bad_reg;
        plan_local_next = plan_local_reg;
        plan_origin_next = plan_origin_reg;
        in_sdo_next = in_sdo_reg;
        arm_valid = 1'b0;
        one_step = s_local && s_req[`ATW_Q_ONE_STEP] &&
                   ((s_req[`ATW_Q_TYPE] == `ATW_MSG_SYNC) ||
                    (s_req[`ATW_Q_TYPE] == `ATW_MSG_PDELAY_RESP));
        plan_port_next = plan_port_reg;
        plan_sw_req_next = plan_sw_req_reg;
        plan_sw_tag_next = plan_sw_tag_reg;
        plan_handle_next = plan_handle_reg;
        plan_seq_next = plan_seq_reg;
        plan_dom_next = plan_dom_reg;
        plan_epoch_next = plan_epoch_reg;
        plan_rec_next = plan_rec_reg;

        if (in_accept) begin
            in_crc_next   = in_crc_out;
            in_frame_next = !s_eof;
            if (s_eof) begin
                in_beat_next = {INDEX_W{1'b0}};
            end else if (in_index != INDEX_MAX) begin
                in_beat_next = in_index + 1'b1;
            end

            // Open a plan and take the sideband
            if (s_sof) begin
                parse_next = PS_ETH;
                et_beat_next = 4'd6;
                tags_next = 2'd0;
                udp_next = 1'b0;
                plan_edit_next[in_ptr_reg] = one_step;
                plan_origin_next[in_ptr_reg] = one_step && s_req[`ATW_Q_ORIGIN_NOW];
                plan_link_next[in_ptr_reg] = 1'b0;
                plan_cks_next[in_ptr_reg] = 1'b0;
                plan_seen_next[in_ptr_reg] = 1'b0;
                plan_fcs_bad_next[in_ptr_reg] = 1'b0;
                plan_len_next[in_ptr_reg*LEN_W+:LEN_W] = {LEN_W{1'b1}};
                plan_local_next[in_ptr_reg] = s_local;
                arm_valid = one_step && !s_req[`ATW_Q_ORIGIN_NOW];
                plan_port_next[in_ptr_reg*PW+:PW] = s_in_port;
                plan_sw_req_next[in_ptr_reg] = s_sw_req && !s_local;
                plan_sw_tag_next[in_ptr_reg*16+:16] = s_sw_tag;
                plan_handle_next[in_ptr_reg*`ATW_HANDLE_W +: `ATW_HANDLE_W] =
                    s_local ? s_req[`ATW_Q_HANDLE] : {`ATW_HANDLE_W{1'b0}};
                plan_seq_next[in_ptr_reg*16+:16] = s_local ? s_req[`ATW_Q_SEQ] : 16'd0;
                plan_dom_next[in_ptr_reg*`ATW_DOM_W +: `ATW_DOM_W] =
                    s_local ? s_req[`ATW_Q_DOM] : {`ATW_DOM_W{1'b0}};
                plan_epoch_next[in_ptr_reg*`ATW_EPOCH_W +: `ATW_EPOCH_W] =
                    s_local ? s_req[`ATW_Q_DOM_EPOCH] : {`ATW_EPOCH_W{1'b0}};
                plan_rec_next[in_ptr_reg] = s_local && !one_step &&
                    ((s_req[`ATW_Q_TYPE] == `ATW_MSG_SYNC) ||
                     (s_req[`ATW_Q_TYPE] == `ATW_MSG_PDELAY_RESP) ||
                     (s_req[`ATW_Q_TYPE] == `ATW_MSG_PDELAY_REQ));
            end

            // Find the EtherType behind up to two VLAN tags
            if ((s_sof ? PS_ETH : parse_reg) == PS_ETH && in_index == {{(INDEX_W-4){1'b0}}, et_beat_reg}) begin
                if ((s_data == `ATW_ETHERTYPE_VLAN || s_data == `ATW_ETHERTYPE_QINQ) && tags_reg != 2'd2) begin
                    et_beat_next = et_beat_reg + 4'd2;
                    tags_next    = tags_reg + 1'b1;
                end else if (s_data == `ATW_ETHERTYPE_PTP) begin
                    parse_next                     = PS_PTP;
                    plan_ptp_next[in_ptr_reg*6+:6] = in_index[5:0] + 6'd1;
                end else if (s_data == `ATW_ETHERTYPE_IPV4) begin
                    parse_next   = PS_IP4;
                    l3_beat_next = in_index[5:0] + 6'd1;
                end else if (s_data == `ATW_ETHERTYPE_IPV6) begin
                    parse_next   = PS_IP6;
                    l3_beat_next = in_index[5:0] + 6'd1;
                end else begin
                    parse_next = PS_DONE;
                end
            end

            // Check IPv4 without options or fragments, UDP to the event port
            if (!s_sof && parse_reg == PS_IP4) begin
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg} && s_data[15:8] != 8'h45) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg + 6'd3} && s_data[13:0] != 14'd0) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg + 6'd4} && s_data[7:0] != 8'd17) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg + 6'd11} && s_data != `ATW_UDP_EVENT) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W - 6) {1'b0}}, l3_beat_reg + 6'd13}) begin
                    parse_next                      = PS_PTP;
                    udp_next                        = 1'b1;
                    plan_hc_next[in_ptr_reg*16+:16] = s_data;
                    plan_ptp_next[in_ptr_reg*6+:6]  = l3_beat_reg + 6'd14;
                end
            end

            // Check IPv6 with UDP as the next header
            if (!s_sof && parse_reg == PS_IP6) begin
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg} && s_data[15:12] != 4'd6) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg + 6'd3} && s_data[15:8] != 8'd17) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W-6){1'b0}}, l3_beat_reg + 6'd21} && s_data != `ATW_UDP_EVENT) begin
                    parse_next = PS_DONE;
                end
                if (in_index == {{(INDEX_W - 6) {1'b0}}, l3_beat_reg + 6'd23}) begin
                    parse_next                      = PS_PTP;
                    udp_next                        = 1'b1;
                    plan_hc_next[in_ptr_reg*16+:16] = s_data;
                    plan_ptp_next[in_ptr_reg*6+:6]  = l3_beat_reg + 6'd24;
                end
            end

            // Decide the edit on the first PTP word
            if (!s_sof && parse_reg == PS_PTP) begin
                if (in_index == {{(INDEX_W - 6) {1'b0}}, plan_ptp_reg[in_ptr_reg*6+:6]}) begin
                    in_sdo_next = s_data[15:12];
                    if (s_data[3:0] == `ATW_VERSION_PTP && {{(32-PW){1'b0}}, plan_port_reg[in_ptr_reg*PW +: PW]} < NUM_PORTS &&
                        !plan_local_reg[in_ptr_reg] && plan_transit_reg) begin
                        if (s_data[11:8] == `ATW_MSG_SYNC && (udp_reg ? (tc_cfg != 2'b00) : tc_cfg[1])) begin
                            plan_edit_next[in_ptr_reg] = 1'b1;
                            plan_link_next[in_ptr_reg] = tc_cfg[1];
                            plan_cks_next[in_ptr_reg] = udp_reg && (plan_hc_reg[in_ptr_reg*16 +: 16] != 16'd0);
                        end
                        if (s_data[11:8] == `ATW_MSG_DELAY_REQ && udp_reg && tc_cfg[0]) begin
                            plan_edit_next[in_ptr_reg] = 1'b1;
                            plan_cks_next[in_ptr_reg]  = plan_hc_reg[in_ptr_reg*16+:16] != 16'd0;
                        end
                    end
                end

                // Ask for the rate product once the domain is known
                if (in_index == {{(INDEX_W-6){1'b0}}, plan_ptp_reg[in_ptr_reg*6 +: 6] + 6'd2} &&
                    plan_edit_reg[in_ptr_reg] && !plan_local_reg[in_ptr_reg]) begin
                    arm_valid = 1'b1;
                end

                for (k = 0; k < 4; k = k + 1) begin
                    if (in_index == {{(INDEX_W-6){1'b0}}, plan_ptp_reg[in_ptr_reg*6 +: 6] + 6'd4 + k[5:0]}) begin
                        plan_corr_next[in_ptr_reg*IW+(3-k)*16+:16] = s_data;
                    end
                end
                if (in_index == {{(INDEX_W-6){1'b0}}, plan_ptp_reg[in_ptr_reg*6 +: 6] + 6'd7}) begin
                    plan_seen_next[in_ptr_reg] = 1'b1;
                    parse_next                 = PS_DONE;
                end
            end

            // Close the plan with the length and the received FCS check
            if (s_eof) begin
                in_ptr_next = ~in_ptr_reg;
                plan_len_next[in_ptr_reg*LEN_W +: LEN_W] = {in_index, 1'b0} + LEN_TWO - {{(LEN_W-1){1'b0}}, s_odd};
                plan_fcs_bad_next[in_ptr_reg] = !s_local && (in_crc_out != CRC_RESIDUE);
                parse_next = PS_DONE;
            end
        end
    end

    // Match the domain of a transit message, an unknown domain keeps a ratio of 1
    always @(*) begin
        dom_found = 1'b0;
        dom_rate  = {RW{1'b0}};
        for (i = NUM_DOMAINS - 1; i >= 0; i = i - 1) begin
            if (cfg_dom_enable[i] && cfg_dom_number[i*8 +: 8] == s_data[15:8] &&
                cfg_dom_major_sdo[i*4 +: 4] == in_sdo_reg) begin
                dom_found = 1'b1;
                dom_rate  = dom_rate_ratio[i*RW+:RW];
            end
        end
    end

    // Take the rate of an arm apart from the accept, so PHY TX ready stays out of 25 x rate
    always @(*) begin
        arm_rate = s_sof ? s_req[`ATW_Q_RATE] : (dom_found ? dom_rate : {RW{1'b0}});
    end

    // Registers and counters
    assign edited_event  = e_move && corr_beat && corr_word == 2'd0 && corr_go;
    assign skipped_event = e_move && corr_beat && corr_word == 2'd0 && !corr_go;
    assign csum_event    = e_move && cks_beat && cks_valid_reg;

    atw_edit_regs u_regs (
        .clk          (clk),
        .rst_n        (rst_n),
        .port_index   (port_index),
        .reg_valid    (reg_valid),
        .reg_write    (reg_write),
        .reg_addr     (reg_addr),
        .reg_wdata    (reg_wdata),
        .reg_rdata    (reg_rdata),
        .reg_hit      (reg_hit),
        .edited_event (edited_event),
        .skipped_event(skipped_event),
        .csum_event   (csum_event),
        .tc_cfg       (tc_cfg)
    );

    atw_edit_rate #(
        .PLANS(PLANS)
    ) u_rate (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_index     (port_index),
        .port_rst       (port_rst),
        .port_speed     (port_speed),
        .reg_valid      (reg_valid),
        .reg_write      (reg_write),
        .reg_addr       (reg_addr),
        .reg_wdata      (reg_wdata),
        .local_time     (local_time),
        .open_valid     (in_accept && s_sof),
        .open_plan      (in_ptr_reg),
        .open_anchor    (s_local ? s_req[`ATW_Q_REF] : s_ts),
        .arm_valid      (arm_valid),
        .arm_plan       (in_ptr_reg),
        .arm_rate       (arm_rate),
        .sent_valid     (tx_sof),
        .phase_valid    (phase_done),
        .phase          (phase_used),
        .head_plan      (edit_ptr_reg),
        .head_run_ok    (head_run_ok),
        .head_run       (head_run),
        .head_prod_ready(head_prod_ready),
        .head_prod      (head_prod),
        .head_acc       (head_acc),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag)
    );

    // Keep the transit flag of the frame being parsed
    always @(*) begin
        plan_transit_next = plan_transit_reg;
        if (in_accept && s_sof) begin
            plan_transit_next = s_transit && !s_local;
        end
    end

    atw_edit_calc u_calc (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .tx_sof         (tx_sof),
        .phase_valid    (m_phy_tx_phase_valid),
        .phase          (m_phy_tx_phase),
        .tx_ts_valid    (tx_ts_valid),
        .tx_ts_dom      (tx_ts_dom),
        .edit           (p_edit),
        .origin_now     (p_origin),
        .add_link       (p_link),
        .link_delay     (p_link_delay),
        .old_corr       (p_corr),
        .old_seen       (p_seen),
        .old_checksum   (p_hc),
        .head_run_ok    (head_run_ok),
        .head_run       (head_run),
        .head_prod_ready(head_prod_ready),
        .head_prod      (head_prod),
        .head_acc       (head_acc),
        .phase_done     (phase_done),
        .phase_used     (phase_used),
        .edit_bad       (edit_bad),
        .new_valid      (new_valid_reg),
        .new_corr       (new_corr_reg),
        .cks_valid      (cks_valid_reg),
        .cks_new        (cks_new_reg),
        .origin_valid   (origin_valid_reg),
        .origin         (origin_reg)
    );

    // Rewrite correction, checksum and FCS at the edit stage
    always @(*) begin
        edit_beat_next  = edit_beat_reg;
        edit_ptr_next   = edit_ptr_reg;
        out_crc_next    = out_crc_reg;
        corr_on_next    = corr_on_reg;
        cks_done_next   = cks_done_reg;
        cks_missed_next = cks_missed_reg;

        cks_beat        = p_cks && (e_index == {{(INDEX_W - 6) {1'b0}}, p_ptp - 6'd1});
        corr_beat       = 1'b0;
        corr_word       = 2'd0;
        for (k = 0; k < 4; k = k + 1) begin
            if (p_edit && e_index == {{(INDEX_W - 6) {1'b0}}, p_ptp + 6'd4 + k[5:0]}) begin
                corr_beat = 1'b1;
                corr_word = k[1:0];
            end
        end
        origin_beat = 1'b0;
        origin_word = 3'd0;
        for (k = 0; k < 5; k = k + 1) begin
            if (p_origin && e_index == {{(INDEX_W - 6) {1'b0}}, p_ptp + 6'd17 + k[5:0]}) begin
                origin_beat = 1'b1;
                origin_word = k[2:0];
            end
        end
        if (corr_word == 2'd0) begin
            corr_go = new_valid_reg && !cks_missed_reg && (!p_cks || cks_done_reg);
        end else begin
            corr_go = corr_on_reg;
        end

        // Substitute edited words
        edit_data = e_data;
        if (cks_beat && cks_valid_reg) begin
            edit_data = cks_new_reg;
        end
        if (corr_beat && corr_go) begin
            edit_data = new_corr_reg[{~corr_word, 4'd0}+:16];
        end
        if (origin_beat && origin_valid_reg) begin
            edit_data = origin_reg[{3'd4-origin_word, 4'd0}+:16];
        end
        e_out_data   = edit_data;

        // Place the regenerated FCS, corrupted again if the frame came in bad
        regen        = p_local || corr_on_reg;
        byte_pos     = {e_index, 1'b0};
        fcs_pos      = p_len - LEN_FOUR;
        crc_one_byte = (byte_pos + 1'b1 == fcs_pos);
        fcs_value    = crc_one_byte ? ~out_crc_out : ~out_crc_reg;
        fcs_final    = fcs_value ^ (p_fcs_bad ? FCS_CORRUPT : 32'd0);
        fcs_byte     = byte_pos[1:0] - fcs_pos[1:0];
        if (regen && p_len >= LEN_MIN) begin
            if (crc_one_byte) begin
                e_out_data = {edit_data[15:8], fcs_final[7:0]};
            end else if (byte_pos >= fcs_pos) begin
                case (fcs_byte)
                    2'd0:    e_out_data = {fcs_final[7:0], fcs_final[15:8]};
                    2'd1:    e_out_data = {fcs_final[15:8], fcs_final[23:16]};
                    2'd2:    e_out_data = {fcs_final[23:16], fcs_final[31:24]};
                    default: e_out_data = {fcs_final[31:24], 8'h00};
                endcase
            end
        end

        if (e_move) begin
            if (e_sof || byte_pos < fcs_pos) begin
                out_crc_next = out_crc_out;
            end
            if (e_eof) begin
                edit_beat_next = {INDEX_W{1'b0}};
                edit_ptr_next  = ~edit_ptr_reg;
            end else if (e_index != INDEX_MAX) begin
                edit_beat_next = e_index + 1'b1;
            end
            if (e_sof) begin
                corr_on_next    = 1'b0;
                cks_done_next   = 1'b0;
                cks_missed_next = 1'b0;
            end
            if (cks_beat) begin
                cks_done_next   = cks_valid_reg;
                cks_missed_next = !cks_valid_reg;
            end
            if (corr_beat && corr_word == 2'd0) begin
                corr_on_next = corr_go;
            end
        end
    end

    // Shift the line and end an open PHY frame on a reset
    always @(*) begin
        line_valid_next = line_valid_reg;
        line_data_next  = line_data_reg;
        line_sof_next   = line_sof_reg;
        line_eof_next   = line_eof_reg;
        line_odd_next   = line_odd_reg;
        line_err_next   = line_err_reg;
        abort_next      = abort_reg;
        phy_open_next   = phy_open_reg;
        plan_count_next = plan_count_reg;

        if (out_take) begin
            if (m_phy_tx_eof) begin
                phy_open_next = 1'b0;
            end else if (m_phy_tx_sof) begin
                phy_open_next = 1'b1;
            end
        end
        open_after = phy_open_next;

        if (in_accept && s_sof) begin
            plan_count_next = plan_count_next + 1'b1;
        end
        if (e_move && e_eof) begin
            plan_count_next = plan_count_next - 1'b1;
        end

        if (advance) begin
            for (i = 1; i <= EDIT_STAGE; i = i + 1) begin
                line_valid_next[i]       = line_valid_reg[i-1];
                line_data_next[i*BW+:BW] = line_data_reg[(i-1)*BW+:BW];
                line_sof_next[i]         = line_sof_reg[i-1];
                line_eof_next[i]         = line_eof_reg[i-1];
                line_odd_next[i]         = line_odd_reg[i-1];
                line_err_next[i]         = line_err_reg[i-1];
            end
            line_valid_next[0]               = in_accept;
            line_data_next[0+:BW]            = s_data;
            line_sof_next[0]                 = s_sof;
            line_eof_next[0]                 = s_eof;
            line_odd_next[0]                 = s_eof && s_odd;
            line_err_next[0]                 = s_eof && s_err;
            line_valid_next[OUT_STAGE]       = e_valid;
            line_data_next[OUT_STAGE*BW+:BW] = e_out_data;
            line_sof_next[OUT_STAGE]         = e_sof;
            line_eof_next[OUT_STAGE]         = line_eof_reg[EDIT_STAGE];
            line_odd_next[OUT_STAGE]         = line_odd_reg[EDIT_STAGE];
            line_err_next[OUT_STAGE]         = line_err_reg[EDIT_STAGE];
        end

        if (line_rst) begin
            line_valid_next[EDIT_STAGE:0] = {(EDIT_STAGE + 1) {1'b0}};
            plan_count_next               = 2'd0;
        end
        if (!rst_n) begin
            line_sof_next[EDIT_STAGE:0] = {(EDIT_STAGE + 1) {1'b0}};
            line_eof_next[EDIT_STAGE:0] = {(EDIT_STAGE + 1) {1'b0}};
            line_odd_next[EDIT_STAGE:0] = {(EDIT_STAGE + 1) {1'b0}};
            line_err_next[EDIT_STAGE:0] = {(EDIT_STAGE + 1) {1'b0}};
        end

        // Close the output frame after a reset. A waiting beat stays offered, and one inside
        // the frame becomes its eof. The flag of the open frame is cleared once the eof is
        // on the output, and abort_reg keeps the close going until that eof is taken.
        if (line_rst || abort_reg) begin
            phy_open_next = 1'b0;
            abort_next    = 1'b1;
            if (!(m_phy_tx_valid && !m_phy_tx_ready)) begin
                line_valid_next[OUT_STAGE]       = open_after;
                line_data_next[OUT_STAGE*BW+:BW] = out_take ? e_out_data : m_phy_tx_data;
                line_sof_next[OUT_STAGE]         = 1'b0;
                line_eof_next[OUT_STAGE]         = 1'b1;
                line_odd_next[OUT_STAGE]         = 1'b0;
                line_err_next[OUT_STAGE]         = 1'b1;
                abort_next                       = open_after;
            end else if (phy_open_reg) begin
                line_eof_next[OUT_STAGE] = 1'b1;
                line_odd_next[OUT_STAGE] = 1'b0;
                line_err_next[OUT_STAGE] = 1'b1;
            end
        end
    end

    // Capture the TSU sideband as the sof enters the output register
    always @(*) begin
        tx_handle_next = tx_handle_reg;
        tx_seq_next    = tx_seq_reg;
        tx_dom_next    = tx_dom_reg;
        tx_epoch_next  = tx_epoch_reg;
        tx_rec_next    = tx_rec_reg;
        tx_sw_req_next = tx_sw_req_reg;
        tx_sw_tag_next = tx_sw_tag_reg;
        if (e_move && e_sof) begin
            tx_handle_next = plan_handle_reg[edit_ptr_reg*`ATW_HANDLE_W+:`ATW_HANDLE_W];
            tx_seq_next    = plan_seq_reg[edit_ptr_reg*16+:16];
            tx_dom_next    = plan_dom_reg[edit_ptr_reg*`ATW_DOM_W+:`ATW_DOM_W];
            tx_epoch_next  = plan_epoch_reg[edit_ptr_reg*`ATW_EPOCH_W+:`ATW_EPOCH_W];
            tx_rec_next    = plan_rec_reg[edit_ptr_reg];
            tx_sw_req_next = plan_sw_req_reg[edit_ptr_reg];
            tx_sw_tag_next = plan_sw_tag_reg[edit_ptr_reg*16+:16];
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            in_frame_reg     <= 1'b0;
            in_beat_reg      <= {INDEX_W{1'b0}};
            in_crc_reg       <= CRC_INIT;
            parse_reg        <= PS_DONE;
            et_beat_reg      <= 4'd6;
            tags_reg         <= 2'd0;
            l3_beat_reg      <= 6'd0;
            udp_reg          <= 1'b0;
            in_ptr_reg       <= 1'b0;
            plan_transit_reg <= 1'b0;
            in_sdo_reg       <= 4'd0;
            plan_edit_reg    <= {PLANS{1'b0}};
            plan_link_reg    <= {PLANS{1'b0}};
            plan_cks_reg     <= {PLANS{1'b0}};
            plan_ptp_reg     <= {PLANS * 6{1'b0}};
            plan_seen_reg    <= {PLANS{1'b0}};
            plan_fcs_bad_reg <= {PLANS{1'b0}};
            plan_local_reg   <= {PLANS{1'b0}};
            plan_origin_reg  <= {PLANS{1'b0}};
            plan_sw_req_reg  <= {PLANS{1'b0}};
            plan_rec_reg     <= {PLANS{1'b0}};
            edit_ptr_reg     <= 1'b0;
            edit_beat_reg    <= {INDEX_W{1'b0}};
            out_crc_reg      <= CRC_INIT;
            corr_on_reg      <= 1'b0;
            cks_done_reg     <= 1'b0;
            cks_missed_reg   <= 1'b0;
            tx_rec_reg       <= 1'b0;
            tx_sw_req_reg    <= 1'b0;
        end else begin
            in_frame_reg     <= in_frame_next;
            in_beat_reg      <= in_beat_next;
            in_crc_reg       <= in_crc_next;
            parse_reg        <= parse_next;
            et_beat_reg      <= et_beat_next;
            tags_reg         <= tags_next;
            l3_beat_reg      <= l3_beat_next;
            udp_reg          <= udp_next;
            in_ptr_reg       <= in_ptr_next;
            plan_transit_reg <= plan_transit_next;
            in_sdo_reg       <= in_sdo_next;
            plan_edit_reg    <= plan_edit_next;
            plan_link_reg    <= plan_link_next;
            plan_cks_reg     <= plan_cks_next;
            plan_ptp_reg     <= plan_ptp_next;
            plan_seen_reg    <= plan_seen_next;
            plan_fcs_bad_reg <= plan_fcs_bad_next;
            plan_local_reg   <= plan_local_next;
            plan_origin_reg  <= plan_origin_next;
            plan_sw_req_reg  <= plan_sw_req_next;
            plan_rec_reg     <= plan_rec_next;
            edit_ptr_reg     <= edit_ptr_next;
            edit_beat_reg    <= edit_beat_next;
            out_crc_reg      <= out_crc_next;
            corr_on_reg      <= corr_on_next;
            cks_done_reg     <= cks_done_next;
            cks_missed_reg   <= cks_missed_next;
            tx_rec_reg       <= tx_rec_next;
            tx_sw_req_reg    <= tx_sw_req_next;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        plan_hc_reg     <= plan_hc_next;
        plan_corr_reg   <= plan_corr_next;
        plan_len_reg    <= plan_len_next;
        plan_port_reg   <= plan_port_next;
        plan_sw_tag_reg <= plan_sw_tag_next;
        plan_handle_reg <= plan_handle_next;
        plan_seq_reg    <= plan_seq_next;
        plan_dom_reg    <= plan_dom_next;
        plan_epoch_reg  <= plan_epoch_next;
        tx_handle_reg   <= tx_handle_next;
        tx_seq_reg      <= tx_seq_next;
        tx_dom_reg      <= tx_dom_next;
        tx_epoch_reg    <= tx_epoch_next;
        tx_sw_tag_reg   <= tx_sw_tag_next;
    end

    // Take both resets through the next state of the line. The output beat, abort_reg and
    // phy_open_reg then outlast a core reset and close the open frame, and they settle idle
    // after two cycles of reset with ready high whatever they held.
    always @(posedge clk) begin
        line_valid_reg <= line_valid_next;
        line_sof_reg   <= line_sof_next;
        line_eof_reg   <= line_eof_next;
        line_odd_reg   <= line_odd_next;
        line_err_reg   <= line_err_next;
        abort_reg      <= abort_next;
        phy_open_reg   <= phy_open_next;
        plan_count_reg <= plan_count_next;
    end

    // The line data follows its valid bits
    always @(posedge clk) begin
        line_data_reg <= line_data_next;
    end

endmodule
