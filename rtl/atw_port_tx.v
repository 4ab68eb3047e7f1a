// Port egress path

`include "atw_defs.vh"

module atw_port_tx #(
    /* verilator lint_off UNUSEDPARAM */
    parameter NUM_DOMAINS = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [ `ATW_PORT_W-1:0] port_index,
    input wire                    port_rst,
    input wire [`ATW_EPOCH_W-1:0] port_epoch,
    input wire [`ATW_CLKID_W-1:0] cfg_clock_id,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input  wire [             `ATW_NUM_TXQ-1:0] txq_valid,
    input  wire [`ATW_NUM_TXQ*`ATW_TXREQ_W-1:0] txq_data,
    output reg  [             `ATW_NUM_TXQ-1:0] txq_ready,

    input  wire [           `ATW_NUM_ENGINES-1:0] s_body_valid,
    input  wire [`ATW_NUM_ENGINES*`ATW_BWR_W-1:0] s_body_data,
    output wire [           `ATW_NUM_ENGINES-1:0] s_body_ready,

    input  wire                   s_mac_tx_valid,
    input  wire [`ATW_BEAT_W-1:0] s_mac_tx_data,
    input  wire                   s_mac_tx_sof,
    input  wire                   s_mac_tx_eof,
    input  wire                   s_mac_tx_odd,
    input  wire                   s_mac_tx_err,
    output wire                   s_mac_tx_ready,
    input  wire                   s_mac_tx_transit,
    input  wire [  `ATW_TS_W-1:0] s_mac_tx_ts,
    input  wire [`ATW_PORT_W-1:0] s_mac_tx_in_port,
    input  wire                   s_mac_tx_sw_req,
    input  wire [           15:0] s_mac_tx_sw_tag,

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
    output wire                    m_odd,
    output wire                    m_err,
    input  wire                    m_ready,
    output wire                    m_local,
    output wire [`ATW_TXREQ_W-1:0] m_req,
    output wire                    m_transit,
    output wire [   `ATW_TS_W-1:0] m_ts,
    output wire [ `ATW_PORT_W-1:0] m_in_port,
    output wire                    m_sw_req,
    output wire [            15:0] m_sw_tag
);

    localparam NQ = `ATW_NUM_TXQ;
    localparam QW = `ATW_TXREQ_W;
    localparam MAC_W = `ATW_BEAT_W + 5 + `ATW_TS_W + `ATW_PORT_W + 17;

    // Mux selection
    localparam [1:0] SEL_NONE = 2'd0;
    localparam [1:0] SEL_LOCAL = 2'd1;
    localparam [1:0] SEL_MAC = 2'd2;

    // Register offsets
    localparam [7:0] OFF_SRC_MAC_LO = 8'h00;
    localparam [7:0] OFF_SRC_MAC_HI = 8'h04;
    localparam [7:0] OFF_MAC_FAIR = 8'h08;
    localparam [7:0] OFF_SPACING = 8'h0C;
    localparam [7:0] OFF_SENT = 8'h20;
    localparam [7:0] OFF_RESP_DROP = 8'h40;
    localparam [7:0] OFF_STALE_DROP = 8'h44;
    localparam [7:0] OFF_HEADLESS = 8'h48;
    localparam [7:0] OFF_MAC_FRAMES = 8'h4C;
    localparam [7:0] OFF_UNDERRUN = 8'h50;
    wire [15:0] win_base = `ATW_WIN_PORT0 + {{(6 - `ATW_PORT_W) {1'b0}}, port_index, 10'd0} + `ATW_PWIN_TX;

    integer i;

    // Configuration and counters
    reg [47:0] src_mac_reg;
    reg [47:0] src_mac_next;
    reg [7:0] mac_fair_reg;
    reg [7:0] mac_fair_next;
    reg [31:0] spacing_reg;
    reg [31:0] spacing_next;
    reg [NQ*32-1:0] sent_reg;
    reg [NQ*32-1:0] sent_next;
    reg [31:0] resp_drop_reg;
    reg [31:0] resp_drop_next;
    reg [31:0] stale_drop_reg;
    reg [31:0] stale_drop_next;
    reg [31:0] headless_reg;
    reg [31:0] headless_next;
    reg [31:0] mac_frames_reg;
    reg [31:0] mac_frames_next;
    reg [31:0] underrun_reg;
    reg [31:0] underrun_next;
    reg [31:0] rdata_reg;
    reg [31:0] rdata_next;
    reg hit_reg;
    reg hit_next;

    // Arbiter and mux state
    reg [31:0] since_resp_reg;
    reg [31:0] since_resp_next;
    reg [1:0] sel_reg;
    reg [1:0] sel_next;
    reg [7:0] local_run_reg;
    reg [7:0] local_run_next;
    reg [1:0] skid_count_reg;
    reg [1:0] skid_count_next;
    reg [MAC_W-1:0] skid_head_reg;
    reg [MAC_W-1:0] skid_head_next;
    reg [MAC_W-1:0] skid_tail_reg;
    reg [MAC_W-1:0] skid_tail_next;
    reg mac_ready_reg;
    reg mac_ready_next;

    reg [NQ-1:0] stale;
    reg [NQ-1:0] posted;
    reg [NQ-1:0] want;
    reg [QW-1:0] pick_req;

    // Request picked and requests to drop in the cycle before
    reg [2:0] pick_reg;
    reg [2:0] pick_next;
    reg pick_valid_reg;
    reg pick_valid_next;
    reg [NQ-1:0] drop_reg;
    reg [NQ-1:0] drop_next;
    reg [NQ-1:0] stale_reg;
    reg [NQ-1:0] stale_next;
    reg follow_last_reg;
    reg follow_last_next;
    reg [NQ-1:0] drop;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [QW-1:0] line_req;
    /* verilator lint_on UNUSEDSIGNAL */
    reg too_soon;
    reg follow_index;
    reg follow_valid;
    reg mac_wait;
    reg local_wait;
    reg reg_window;
    reg [7:0] reg_offset;

    wire build_ready;
    wire build_valid;
    wire [`ATW_BEAT_W-1:0] build_data;
    wire build_sof;
    wire build_eof;
    wire build_err;
    wire [QW-1:0] build_req;
    wire build_underrun;
    wire [NQ-1:0] body_full;
    wire [`ATW_TXB_SLOT_W-1:0] build_slot;
    wire body_rd_en;
    wire [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] body_rd_addr;
    wire [`ATW_TXB_DATA_W-1:0] body_rd_data;
    wire build_done;
    wire pick_live = pick_valid_reg && txq_valid[pick_reg];
    wire build_take = pick_live && build_ready;
    wire build_fire = build_valid && (sel_reg == SEL_LOCAL) && m_ready;
    wire mac_valid = (skid_count_reg != 2'd0);
    wire [`ATW_BEAT_W-1:0] mac_data = skid_head_reg[MAC_W-1-:`ATW_BEAT_W];
    wire mac_sof = skid_head_reg[MAC_W-17];
    wire mac_eof = skid_head_reg[MAC_W-18];
    wire mac_odd = skid_head_reg[MAC_W-19];
    wire mac_err = skid_head_reg[MAC_W-20];
    wire mac_transit = skid_head_reg[MAC_W-21];
    wire [`ATW_TS_W-1:0] mac_ts = skid_head_reg[MAC_W-22-:`ATW_TS_W];
    wire [`ATW_PORT_W-1:0] mac_in_port = skid_head_reg[MAC_W-22-`ATW_TS_W-:`ATW_PORT_W];
    wire mac_sw_req = skid_head_reg[16];
    wire [15:0] mac_sw_tag = skid_head_reg[15:0];
    wire headless = (sel_reg != SEL_MAC) && mac_valid && !mac_sof;
    wire mac_pop = !port_rst && ((sel_reg == SEL_MAC) ? m_ready && mac_valid : headless);
    wire mac_fire = mac_valid && mac_pop;
    wire mac_push = s_mac_tx_valid && s_mac_tx_ready;
    wire [MAC_W-1:0] mac_beat = {
        s_mac_tx_data,
        s_mac_tx_sof,
        s_mac_tx_eof,
        s_mac_tx_odd,
        s_mac_tx_err,
        s_mac_tx_transit,
        s_mac_tx_ts,
        s_mac_tx_in_port,
        s_mac_tx_sw_req,
        s_mac_tx_sw_tag
    };

    atw_tx_store u_store (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_rst  (port_rst),
        .s_valid   (s_body_valid),
        .s_data    (s_body_data),
        .s_ready   (s_body_ready),
        .line_full (body_full),
        .take      (build_take),
        .take_line (pick_reg),
        .take_slot (build_slot),
        .drop      (drop),
        .build_done(build_done),
        .rd_en     (body_rd_en),
        .rd_addr   (body_rd_addr),
        .rd_data   (body_rd_data)
    );

    atw_tx_build u_build (
        .clk          (clk),
        .rst_n        (rst_n),
        .port_index   (port_index),
        .port_rst     (port_rst),
        .cfg_clock_id (cfg_clock_id),
        .src_mac      (src_mac_reg),
        .s_valid      (pick_live),
        .s_ready      (build_ready),
        .s_line       (pick_reg),
        .s_req        (pick_req),
        .s_slot       (build_slot),
        .body_rd_en   (body_rd_en),
        .body_rd_addr (body_rd_addr),
        .body_rd_data (body_rd_data),
        .done         (build_done),
        .tr_rd_valid  (tr_rd_valid),
        .tr_rd_ready  (tr_rd_ready),
        .tr_rd_port   (tr_rd_port),
        .tr_rd_slot   (tr_rd_slot),
        .tr_rd_index  (tr_rd_index),
        .tr_rsp_valid (tr_rsp_valid),
        .tr_rsp_data  (tr_rsp_data),
        .tr_hold_valid(tr_hold_valid),
        .tr_hold_port (tr_hold_port),
        .tr_hold_slot (tr_hold_slot),
        .tr_hold_set  (tr_hold_set),
        .m_valid      (build_valid),
        .m_data       (build_data),
        .m_sof        (build_sof),
        .m_eof        (build_eof),
        .m_err        (build_err),
        .m_ready      ((sel_reg == SEL_LOCAL) && m_ready),
        .m_req        (build_req),
        .underrun     (build_underrun)
    );

    // Pop the request picked and the requests dropped in the cycle before, so that the ready
    // comes from a register. A request still posted then is the one that was seen.
    always @(*) begin
        pick_req = txq_data[pick_reg*QW+:QW];
        drop     = drop_reg & txq_valid & {NQ{!port_rst}};
        for (i = 0; i < NQ; i = i + 1) begin
            txq_ready[i] = !port_rst && (drop_reg[i] ||
                                         (pick_valid_reg && build_ready && {29'd0, pick_reg} == i));
        end
    end

    // Drop stale requests and Pdelay_Resp inside the spacing, then pick by priority, for the next
    // cycle and from the requests not popped in this one
    always @(*) begin
        too_soon = (spacing_reg != 32'd0) && (since_resp_next < spacing_reg);
        for (i = 0; i < NQ; i = i + 1) begin
            line_req = txq_data[i*QW+:QW];
            stale[i] = line_req[`ATW_Q_PORT_EPOCH] != port_epoch;

            // A request counts once its body is in the slot
            posted[i] = txq_valid[i] && !txq_ready[i] && (!line_req[`ATW_Q_HAS_BODY] || body_full[i]);
        end
        drop_next = posted & (stale | ({{(NQ - 1) {1'b0}}, too_soon} << `ATW_TXQ_PD_RESP));
        stale_next = stale;
        want = posted & ~drop_next;

        // Follow_Up and Pdelay_Resp_Follow_Up share one level and take turns
        follow_valid = want[`ATW_TXQ_FOLLOW_UP] || want[`ATW_TXQ_PD_RFU];
        follow_index = (want[`ATW_TXQ_FOLLOW_UP] && want[`ATW_TXQ_PD_RFU]) ?
            !follow_last_reg : want[`ATW_TXQ_PD_RFU];
        follow_last_next = follow_last_reg;
        if (build_take && (pick_reg == `ATW_TXQ_FOLLOW_UP || pick_reg == `ATW_TXQ_PD_RFU)) begin
            follow_last_next = (pick_reg == `ATW_TXQ_PD_RFU);
        end

        pick_valid_next = 1'b1;
        if (want[`ATW_TXQ_PD_RESP]) begin
            pick_next = `ATW_TXQ_PD_RESP;
        end else if (want[`ATW_TXQ_SYNC]) begin
            pick_next = `ATW_TXQ_SYNC;
        end else if (follow_valid) begin
            pick_next = follow_index ? `ATW_TXQ_PD_RFU : `ATW_TXQ_FOLLOW_UP;
        end else if (want[`ATW_TXQ_PD_REQ]) begin
            pick_next = `ATW_TXQ_PD_REQ;
        end else if (want[`ATW_TXQ_ANNOUNCE]) begin
            pick_next = `ATW_TXQ_ANNOUNCE;
        end else begin
            pick_next       = `ATW_TXQ_SIGNALING;
            pick_valid_next = want[`ATW_TXQ_SIGNALING];
        end
    end

    // Count cycles since the last Pdelay_Resp taken
    always @(*) begin
        since_resp_next = since_resp_reg;
        if (build_take && pick_reg == `ATW_TXQ_PD_RESP) begin
            since_resp_next = 32'd1;
        end else if (since_resp_reg != 32'hFFFF_FFFF) begin
            since_resp_next = since_resp_reg + 1'b1;
        end
    end

    // Switch between builder and MAC only at frame boundaries
    always @(*) begin
        sel_next       = sel_reg;
        local_run_next = local_run_reg;
        mac_wait       = mac_valid && mac_sof;

        // A request being taken or built counts as a waiting local frame
        local_wait     = build_valid || !build_ready || pick_valid_reg;
        case (sel_reg)
            SEL_NONE: begin
                if (local_wait && !(mac_wait && local_run_reg >= mac_fair_reg)) begin
                    if (build_valid) begin
                        sel_next = SEL_LOCAL;
                        if (local_run_reg != 8'hFF) begin
                            local_run_next = local_run_reg + 1'b1;
                        end
                    end
                end else if (mac_wait) begin
                    sel_next       = SEL_MAC;
                    local_run_next = 8'd0;
                end
            end
            SEL_LOCAL: begin
                if (build_fire && build_eof) begin
                    sel_next = SEL_NONE;
                end
            end
            default: begin
                if (mac_fire && mac_eof) begin
                    sel_next = SEL_NONE;
                end
            end
        endcase
    end

    // Take MAC TX into a two-beat skid buffer so that its ready comes from a register
    assign s_mac_tx_ready = mac_ready_reg && !port_rst;

    always @(*) begin
        skid_count_next = skid_count_reg;
        skid_head_next  = skid_head_reg;
        skid_tail_next  = skid_tail_reg;
        case ({
            mac_push, mac_pop && mac_valid
        })
            2'b10: begin
                if (skid_count_reg == 2'd0) begin
                    skid_head_next = mac_beat;
                end else begin
                    skid_tail_next = mac_beat;
                end
                skid_count_next = skid_count_reg + 1'b1;
            end
            2'b01: begin
                skid_head_next  = skid_tail_reg;
                skid_count_next = skid_count_reg - 1'b1;
            end
            2'b11: begin
                if (skid_count_reg == 2'd1) begin
                    skid_head_next = mac_beat;
                end else begin
                    skid_head_next = skid_tail_reg;
                    skid_tail_next = mac_beat;
                end
            end
            default: begin
                skid_count_next = skid_count_reg;
            end
        endcase
        mac_ready_next = (skid_count_next != 2'd2);
    end

    // Beats without a sof are taken and dropped
    assign m_valid   = (sel_reg == SEL_LOCAL) ? build_valid : (sel_reg == SEL_MAC) && mac_valid;
    assign m_data    = (sel_reg == SEL_LOCAL) ? build_data : mac_data;
    assign m_sof     = (sel_reg == SEL_LOCAL) ? build_sof : mac_sof;
    assign m_eof     = (sel_reg == SEL_LOCAL) ? build_eof : mac_eof;
    assign m_odd     = (sel_reg == SEL_LOCAL) ? 1'b0 : mac_odd;
    assign m_err     = (sel_reg == SEL_LOCAL) ? build_err : mac_err;
    assign m_local   = (sel_reg == SEL_LOCAL);
    assign m_req     = build_req;
    assign m_transit = (sel_reg == SEL_MAC) && mac_transit;
    assign m_ts      = mac_ts;
    assign m_in_port = mac_in_port;
    assign m_sw_req  = (sel_reg == SEL_MAC) && mac_sw_req;
    assign m_sw_tag  = mac_sw_tag;

    assign reg_rdata = rdata_reg;
    assign reg_hit   = hit_reg;

    function [31:0] count_up;
        input [31:0] value;
        input inc;
        begin
            count_up = (inc && value != 32'hFFFF_FFFF) ? value + 1'b1 : value;
        end
    endfunction

    // Registers and counters
    always @(*) begin
        reg_window      = (reg_addr & 16'hFF00) == win_base;
        reg_offset      = reg_addr[7:0];
        src_mac_next    = src_mac_reg;
        mac_fair_next   = mac_fair_reg;
        spacing_next    = spacing_reg;
        sent_next       = sent_reg;
        resp_drop_next  = resp_drop_reg;
        stale_drop_next = stale_drop_reg;
        headless_next   = headless_reg;
        mac_frames_next = mac_frames_reg;
        underrun_next   = underrun_reg;
        hit_next        = 1'b0;
        rdata_next      = 32'd0;

        // Clear a counter on any write, keeping an increment of the same cycle
        if (reg_valid && reg_window) begin
            hit_next = 1'b1;
            case (reg_offset)
                OFF_SRC_MAC_LO: rdata_next = src_mac_reg[31:0];
                OFF_SRC_MAC_HI: rdata_next = {16'd0, src_mac_reg[47:32]};
                OFF_MAC_FAIR:   rdata_next = {24'd0, mac_fair_reg};
                OFF_SPACING:    rdata_next = spacing_reg;
                OFF_RESP_DROP:  rdata_next = resp_drop_reg;
                OFF_STALE_DROP: rdata_next = stale_drop_reg;
                OFF_HEADLESS:   rdata_next = headless_reg;
                OFF_MAC_FRAMES: rdata_next = mac_frames_reg;
                OFF_UNDERRUN:   rdata_next = underrun_reg;
                default: begin
                    if (reg_offset >= OFF_SENT && reg_offset < OFF_SENT + 4 * NQ && reg_offset[1:0] == 2'd0) begin
                        rdata_next = sent_reg[(reg_offset[4:2])*32+:32];
                    end else begin
                        hit_next = 1'b0;
                    end
                end
            endcase
            if (reg_write) begin
                rdata_next = 32'd0;
                case (reg_offset)
                    OFF_SRC_MAC_LO: src_mac_next[31:0] = reg_wdata;
                    OFF_SRC_MAC_HI: src_mac_next[47:32] = reg_wdata[15:0];
                    OFF_MAC_FAIR:   mac_fair_next = reg_wdata[7:0];
                    OFF_SPACING:    spacing_next = reg_wdata;
                    OFF_RESP_DROP:  resp_drop_next = 32'd0;
                    OFF_STALE_DROP: stale_drop_next = 32'd0;
                    OFF_HEADLESS:   headless_next = 32'd0;
                    OFF_MAC_FRAMES: mac_frames_next = 32'd0;
                    OFF_UNDERRUN:   underrun_next = 32'd0;
                    default: begin
                        if (hit_next) begin
                            sent_next[(reg_offset[4:2])*32+:32] = 32'd0;
                        end
                    end
                endcase
            end
        end

        for (i = 0; i < NQ; i = i + 1) begin
            sent_next[i*32+:32] =
                count_up(sent_next[i*32+:32], build_take && {29'd0, pick_reg} == i);
        end
        resp_drop_next =
            count_up(resp_drop_next, drop[`ATW_TXQ_PD_RESP] && !stale_reg[`ATW_TXQ_PD_RESP]);
        // Count every stale request, two lines can drop in one cycle
        for (i = 0; i < NQ; i = i + 1) begin
            stale_drop_next = count_up(stale_drop_next, drop[i] && stale_reg[i]);
        end
        headless_next   = count_up(headless_next, headless && mac_pop);
        mac_frames_next = count_up(mac_frames_next, mac_fire && mac_sof && sel_reg == SEL_MAC);
        underrun_next   = count_up(underrun_next, build_underrun);
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            src_mac_reg    <= 48'd0;
            mac_fair_reg   <= 8'd4;
            spacing_reg    <= 32'd0;
            sent_reg       <= {NQ * 32{1'b0}};
            resp_drop_reg  <= 32'd0;
            stale_drop_reg <= 32'd0;
            headless_reg   <= 32'd0;
            mac_frames_reg <= 32'd0;
            underrun_reg   <= 32'd0;
            rdata_reg      <= 32'd0;
            hit_reg        <= 1'b0;
        end else begin
            src_mac_reg    <= src_mac_next;
            mac_fair_reg   <= mac_fair_next;
            spacing_reg    <= spacing_next;
            sent_reg       <= sent_next;
            resp_drop_reg  <= resp_drop_next;
            stale_drop_reg <= stale_drop_next;
            headless_reg   <= headless_next;
            mac_frames_reg <= mac_frames_next;
            underrun_reg   <= underrun_next;
            rdata_reg      <= rdata_next;
            hit_reg        <= hit_next;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            since_resp_reg  <= 32'hFFFF_FFFF;
            pick_reg        <= 3'd0;
            pick_valid_reg  <= 1'b0;
            drop_reg        <= {NQ{1'b0}};
            stale_reg       <= {NQ{1'b0}};
            follow_last_reg <= 1'b0;
            sel_reg         <= SEL_NONE;
            local_run_reg   <= 8'd0;
            skid_count_reg  <= 2'd0;
            skid_head_reg   <= {MAC_W{1'b0}};
            skid_tail_reg   <= {MAC_W{1'b0}};
            mac_ready_reg   <= 1'b1;
        end else begin
            since_resp_reg  <= since_resp_next;
            pick_reg        <= pick_next;
            pick_valid_reg  <= pick_valid_next;
            drop_reg        <= drop_next;
            stale_reg       <= stale_next;
            follow_last_reg <= follow_last_next;
            sel_reg         <= sel_next;
            local_run_reg   <= local_run_next;
            skid_count_reg  <= skid_count_next;
            skid_head_reg   <= skid_head_next;
            skid_tail_reg   <= skid_tail_next;
            mac_ready_reg   <= mac_ready_next;
        end
    end

endmodule
