// Ingress parser checker

`include "atw_defs.vh"

module atw_port_rx_chk #(
    parameter NUM_DOMAINS = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    port_rst,
    input logic [NUM_DOMAINS-1:0]                  cfg_dom_enable,
    input logic [NUM_DOMAINS*8-1:0]                cfg_dom_number,
    input logic [NUM_DOMAINS*4-1:0]                cfg_dom_major_sdo,
    input logic [NUM_DOMAINS*8-1:0]                cfg_dom_minor_sdo,
    input logic                                    s_phy_rx_valid,
    input logic [`ATW_BEAT_W-1:0]                  s_phy_rx_data,
    input logic                                    s_phy_rx_sof,
    input logic                                    s_phy_rx_eof,
    input logic                                    s_phy_rx_odd,
    input logic                                    s_phy_rx_err,
    input logic                                    m_mac_rx_valid,
    input logic [`ATW_BEAT_W-1:0]                  m_mac_rx_data,
    input logic                                    m_mac_rx_sof,
    input logic                                    m_mac_rx_eof,
    input logic                                    m_mac_rx_odd,
    input logic                                    m_mac_rx_err,
    input logic                                    meta_valid,
    input logic                                    ts_valid,
    input logic                                    ts_wait,
    input logic                                    pushed,
    input logic                                    fire,
    input logic                                    own,
    input logic                                    spill,
    input logic [1:0]                              spill_class,
    input logic [1:0]                              class_index,
    input logic [`ATW_DESC_MAX_W-1:0]              desc,
    input logic                                    store_open,
    input logic                                    store_accept,
    input logic                                    word_valid,
    input logic [`ATW_DESC_STRIDE_W-1:0]           word_index,
    input logic [`ATW_DESC_WORD_W-1:0]             word_data,
    input logic                                    store_close,
    input logic                                    store_keep,
    input logic                                    tr_alloc_req,
    input logic                                    tr_alloc_grant,
    input logic [`ATW_TRACE_SLOT_W-1:0]            tr_alloc_slot,
    input logic                                    tr_wr_valid,
    input logic [`ATW_TRACE_SLOT_W-1:0]            tr_wr_slot,
    input logic                                    tr_done_valid,
    input logic [`ATW_TRACE_SLOT_W-1:0]            tr_done_slot
);

    localparam int DELAY = 6;
    localparam int MAX_BYTES = 2048;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Count cycles since reset so the delay line has filled
    int unsigned since_reset;
    always @(posedge clk) begin
        if (!rst_n) since_reset <= 0;
        else if (since_reset < 1000) since_reset <= since_reset + 1;
    end

    wire [20:0] phy_beat = {s_phy_rx_valid, s_phy_rx_sof, s_phy_rx_eof, s_phy_rx_odd, s_phy_rx_err,
                            s_phy_rx_data};

    // Gather the MAC RX beat in a public net. MAC RX is a slice of the delay
    // line, which a property would copy whole at every sampling point, and a
    // plain net would be folded back into the line by Verilator.
    logic [20:0] mac_beat /*verilator public_flat_rd*/;

    assign mac_beat = {m_mac_rx_valid, m_mac_rx_sof, m_mac_rx_eof, m_mac_rx_odd, m_mac_rx_err,
                       m_mac_rx_data};

    // Follow both streams across core resets, from the first reset release on. After every
    // core reset, power-up included, MAC RX leaves out PHY RX up to the next sof or eof.
    bit   released = 1'b0;
    logic rx_cut = 1'b1;
    logic mac_open = 1'b0;
    logic mac_open_after;
    logic [20:0] rx_expect /*verilator public_flat_rd*/;

    assign mac_open_after = m_mac_rx_valid ? (m_mac_rx_sof || mac_open) && !m_mac_rx_eof : mac_open;
    assign rx_expect = {s_phy_rx_valid && (!rx_cut || s_phy_rx_sof), phy_beat[19:0]};

    always @(posedge clk) begin
        if (rst_n) released <= 1'b1;
        mac_open <= mac_open_after;
        if (!rst_n) begin
            rx_cut <= 1'b1;
        end else if (s_phy_rx_valid && (s_phy_rx_sof || s_phy_rx_eof)) begin
            rx_cut <= 1'b0;
        end
    end

    // MAC RX repeats PHY RX six cycles later
    assert property (since_reset > DELAY |->
                     mac_beat[20] == $past(rx_expect[20], DELAY))
        else $error("atw_port_rx: m_mac_rx_valid differs from PHY RX six cycles earlier");
    assert property (since_reset > DELAY && mac_beat[20] |->
                     mac_beat == $past(rx_expect, DELAY))
        else $error("atw_port_rx: MAC RX beat differs from PHY RX six cycles earlier");

    // MAC RX frames start with sof, and a core reset closes an open one with eof and err. A sof
    // inside a frame is allowed because PHY RX can cut a frame with the next sof.
    assert property (disable iff (!released) m_mac_rx_valid && !m_mac_rx_sof |-> mac_open)
        else $error("atw_port_rx: MAC RX beat without sof outside a frame");
    assert property (disable iff (!released) !rst_n && mac_open_after |=>
                     m_mac_rx_valid && m_mac_rx_eof && m_mac_rx_err)
        else $error("atw_port_rx: core reset did not close the open MAC RX frame with eof and err");

    // Independent frame check: FCS, header bounds, version, length and domain
    byte unsigned frame_bytes[MAX_BYTES];
    int           frame_size;
    bit           frame_open;
    bit           frame_reset;
    bit           last_frame_ok;
    bit           last_frame_l2;

    function automatic logic [31:0] crc_of(int count);
        logic [31:0] crc;
        crc = 32'hFFFF_FFFF;
        for (int i = 0; i < count; i++) begin
            crc = crc ^ {24'd0, frame_bytes[i]};
            for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
        return ~crc;
    endfunction

    function automatic int get16(int first);
        return (int'(frame_bytes[first]) << 8) | int'(frame_bytes[first+1]);
    endfunction

    // Offset of the PTP message, -1 when the frame is not PTP
    function automatic int ptp_offset(output bit layer2);
        int position;
        int tags;
        int ethertype;
        int udp_first;
        int end_of_data;
        layer2 = 0;
        end_of_data = frame_size - 4;
        if (end_of_data < 14) return -1;
        position = 12;
        tags = 0;
        ethertype = get16(position);
        while ((ethertype == 16'h8100 || ethertype == 16'h88A8) && tags < 2) begin
            position += 4;
            tags++;
            ethertype = get16(position);
        end
        position += 2;
        if (ethertype == 16'h88F7) begin
            layer2 = 1;
            return (position <= end_of_data) ? position : -1;
        end
        if (ethertype == 16'h0800) begin
            if (frame_bytes[position][7:4] != 4 || frame_bytes[position][3:0] < 5) return -1;
            if (frame_bytes[position+6][5:0] != 0 || frame_bytes[position+7] != 0) return -1;
            if (frame_bytes[position+9] != 17) return -1;
            udp_first = position + 4 * frame_bytes[position][3:0];
        end else if (ethertype == 16'h86DD) begin
            if (frame_bytes[position][7:4] != 6 || frame_bytes[position+6] != 17) return -1;
            udp_first = position + 40;
        end else begin
            return -1;
        end
        if (udp_first + 8 > end_of_data) return -1;
        if (get16(udp_first + 2) != 319 && get16(udp_first + 2) != 320) return -1;
        return udp_first + 8;
    endfunction

    function automatic bit frame_acceptable(bit err);
        int first;
        int avail;
        int domain;
        bit layer2;
        logic [31:0] fcs;
        logic [3:0] msg_type;
        logic [3:0] major;
        first = ptp_offset(layer2);
        last_frame_l2 = layer2;
        if (first < 0 || err || frame_size < 5) return 0;
        fcs = {frame_bytes[frame_size-1], frame_bytes[frame_size-2], frame_bytes[frame_size-3],
               frame_bytes[frame_size-4]};
        if (crc_of(frame_size - 4) != fcs) return 0;
        avail = frame_size - 4 - first;
        if (avail < 34) return 0;
        if (frame_bytes[first+1][3:0] != 4'd2) return 0;
        if (get16(first + 2) > avail) return 0;
        msg_type = frame_bytes[first][3:0];
        major = frame_bytes[first][7:4];
        if (major == 4'd2 && (msg_type == 4'h2 || msg_type == 4'h3 || msg_type == 4'hA)) begin
            return frame_bytes[first+4] == 0 && frame_bytes[first+5] == 0;
        end
        domain = -1;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (cfg_dom_enable[d] && cfg_dom_number[d*8 +: 8] == frame_bytes[first+4] && domain < 0)
                domain = d;
        end
        if (domain < 0) return 0;
        return cfg_dom_major_sdo[domain*4 +: 4] == major &&
               cfg_dom_minor_sdo[domain*8 +: 8] == frame_bytes[first+5];
    endfunction

    // Collect the PHY RX bytes of each frame
    always @(posedge clk) begin
        if (!rst_n) begin
            frame_open <= 0;
            frame_size = 0;
            last_frame_ok <= 0;
            last_frame_l2 = 0;
        end else begin
            if (port_rst) frame_reset <= 1;
            if (s_phy_rx_valid && (s_phy_rx_sof || frame_open)) begin
                if (s_phy_rx_sof) begin
                    frame_size = 0;
                    frame_reset <= port_rst;
                end
                if (frame_size < MAX_BYTES - 1) begin
                    frame_bytes[frame_size] = s_phy_rx_data[15:8];
                    frame_size++;
                    if (!(s_phy_rx_eof && s_phy_rx_odd)) begin
                        frame_bytes[frame_size] = s_phy_rx_data[7:0];
                        frame_size++;
                    end
                end
                frame_open <= !s_phy_rx_eof;
                if (s_phy_rx_eof) begin
                    last_frame_ok <= frame_acceptable(s_phy_rx_err) && !frame_reset && !port_rst &&
                                     !(s_phy_rx_sof && port_rst);
                end
            end
        end
    end

    // The TSU answers every meta_valid once, before the next one. A frame skips
    // one answer at most, the one still owed at its sof.
    assert property (ts_valid |-> ts_wait)
        else $error("atw_port_rx: ts_valid with no meta_valid waiting for it");
    assert property (meta_valid |-> !ts_wait || ts_valid)
        else $error("atw_port_rx: meta_valid while the last one is still unanswered");

    // A descriptor only comes from an acceptable layer-2 frame
    assert property (pushed |-> last_frame_ok && last_frame_l2)
        else $error("atw_port_rx: descriptor pushed for a frame that failed a check");
    assert property (pushed |-> !port_rst)
        else $error("atw_port_rx: descriptor pushed during port reset");

    // Every word of a kept descriptor, written before or after its verdict,
    // equals the word of the descriptor assembled at the verdict
    localparam int WW = `ATW_DESC_WORD_W;
    localparam int NW = `ATW_DESC_MAX_WORDS;

    logic [`ATW_DESC_MAX_W-1:0] early_words;
    logic [NW-1:0]              early_mask;
    logic [`ATW_DESC_MAX_W-1:0] verdict_desc;
    int                         spill_cycles;

    always @(posedge clk) begin
        if (!rst_n) begin
            early_mask <= '0;
            spill_cycles <= 0;
        end else begin
            if (word_valid && !spill) begin
                early_words[int'(word_index)*WW+:WW] <= word_data;
                early_mask[word_index] <= 1'b1;
            end
            if (word_valid && spill) begin
                assert (word_data == verdict_desc[int'(word_index)*WW+:WW])
                else $error("atw_port_rx: word %0d written after the verdict is %h, assembled %h",
                            word_index, word_data, verdict_desc[int'(word_index)*WW+:WW]);
            end
            if (fire && own && pushed) begin
                verdict_desc <= desc;
                for (int k = 0; k < NW; k++) begin
                    if (early_mask[k]) begin
                        assert (early_words[k*WW+:WW] == desc[k*WW+:WW])
                        else $error("atw_port_rx: word %0d written before the verdict is %h, assembled %h",
                                    k, early_words[k*WW+:WW], desc[k*WW+:WW]);
                    end
                end
            end
            if (store_open && store_accept) early_mask <= '0;
            spill_cycles <= spill ? spill_cycles + 1 : 0;
        end
    end

    // A descriptor still being written after its verdict is a sync or pdelay
    // one, it keeps its class and it is done within four cycles, well before
    // the next frame's first PTP header beat clears the parser's fields
    assert property (spill |-> spill_class != `ATW_CLASS_ANNOUNCE && class_index == spill_class)
        else $error("atw_port_rx: descriptor of class %0d written after its verdict", spill_class);
    assert property (spill_cycles <= 4)
        else $error("atw_port_rx: descriptor written %0d cycles after its verdict", spill_cycles);
    assert property (store_close && store_keep |-> own || spill)
        else $error("atw_port_rx: slot kept by no frame");

    // PathTrace writes at most one per four cycles, only into a granted slot
    assert property (tr_wr_valid |-> !$past(tr_wr_valid, 1) && !$past(tr_wr_valid, 2) &&
                                     !$past(tr_wr_valid, 3))
        else $error("atw_port_rx: pathTrace writes closer than four cycles");

    // Follow the slots the parser holds. A port reset frees them in the store,
    // a grant in its cycle included, so no write or done may name them after.
    bit [(1 << `ATW_TRACE_SLOT_W)-1:0] granted;
    always @(posedge clk) begin
        if (!rst_n) begin
            granted <= 0;
        end else begin
            bit [(1 << `ATW_TRACE_SLOT_W)-1:0] next_granted;
            next_granted = granted;
            if (tr_done_valid) next_granted[tr_done_slot] = 0;
            if (tr_alloc_grant) next_granted[tr_alloc_slot] = 1;
            if (port_rst) next_granted = 0;
            granted <= next_granted;
        end
    end

    assert property (tr_wr_valid |-> granted[tr_wr_slot] || port_rst)
        else $error("atw_port_rx: pathTrace write to slot %0d that was not granted", tr_wr_slot);
    assert property (tr_done_valid |-> granted[tr_done_slot] || port_rst)
        else $error("atw_port_rx: pathTrace done for slot %0d that was not granted", tr_done_slot);
    assert property (tr_alloc_req |=> !tr_alloc_req)
        else $error("atw_port_rx: slot request longer than one cycle");

endmodule

bind atw_port_rx atw_port_rx_chk #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_atw_port_rx_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_rst         (port_rst),
    .cfg_dom_enable   (cfg_dom_enable),
    .cfg_dom_number   (cfg_dom_number),
    .cfg_dom_major_sdo(cfg_dom_major_sdo),
    .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
    .s_phy_rx_valid   (s_phy_rx_valid),
    .s_phy_rx_data    (s_phy_rx_data),
    .s_phy_rx_sof     (s_phy_rx_sof),
    .s_phy_rx_eof     (s_phy_rx_eof),
    .s_phy_rx_odd     (s_phy_rx_odd),
    .s_phy_rx_err     (s_phy_rx_err),
    .m_mac_rx_valid   (m_mac_rx_valid),
    .m_mac_rx_data    (m_mac_rx_data),
    .m_mac_rx_sof     (m_mac_rx_sof),
    .m_mac_rx_eof     (m_mac_rx_eof),
    .m_mac_rx_odd     (m_mac_rx_odd),
    .m_mac_rx_err     (m_mac_rx_err),
    .meta_valid       (meta_valid),
    .ts_valid         (ts_valid),
    .ts_wait          (ts_wait_reg),
    .pushed           (pushed),
    .fire             (fire),
    .own              (own_reg),
    .spill            (spill_reg),
    .spill_class      (spill_class_reg),
    .class_index      (class_index),
    .desc             (desc),
    .store_open       (store_open),
    .store_accept     (store_accept),
    .word_valid       (word_valid),
    .word_index       (word_index),
    .word_data        (desc[word_index*`ATW_DESC_WORD_W+:`ATW_DESC_WORD_W]),
    .store_close      (store_close),
    .store_keep       (store_keep),
    .tr_alloc_req     (tr_alloc_req),
    .tr_alloc_grant   (tr_alloc_grant),
    .tr_alloc_slot    (tr_alloc_slot),
    .tr_wr_valid      (tr_wr_valid),
    .tr_wr_slot       (tr_wr_slot),
    .tr_done_valid    (tr_done_valid),
    .tr_done_slot     (tr_done_slot)
);
