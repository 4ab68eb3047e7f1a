// Descriptor store checker

`include "atw_defs.vh"

module atw_desc_store_chk (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         port_rst,
    input logic [`ATW_EPOCH_W-1:0]                      port_epoch,
    input logic                                         open,
    input logic                                         close,
    input logic                                         push,
    input logic [1:0]                                   s_class,
    input logic [`ATW_DESC_STRIDE_W-1:0]                s_word_index,
    input logic [`ATW_DESC_WORD_W-1:0]                  s_word_data,
    input logic [`ATW_DESC_SLOT_W-1:0]                  alloc_slot,
    input logic [`ATW_NUM_CLASSES-1:0]                  desc_req,
    input logic [`ATW_NUM_CLASSES-1:0]                  desc_grant,
    input logic [`ATW_NUM_CLASSES-1:0]                  desc_word_valid,
    input logic [`ATW_DESC_WORD_W-1:0]                  desc_word_data,
    input logic                                         desc_word_last,
    input logic                                         desc_word_drop,
    input logic [`ATW_DESC_SLOTS-1:0]                   free_reg,
    input logic [`ATW_NUM_CLASSES*`ATW_CLASS_FIFO_DEPTH*`ATW_DESC_SLOT_W-1:0] queue_reg,
    input logic [`ATW_NUM_CLASSES*2-1:0]                head_reg,
    input logic [`ATW_NUM_CLASSES*3-1:0]                level_reg,
    input logic                                         wr_busy_reg,
    input logic [`ATW_DESC_SLOT_W-1:0]                  wr_slot_reg,
    input logic                                         wr_en,
    input logic [`ATW_DESC_SLOT_W+`ATW_DESC_STRIDE_W-1:0] wr_addr,
    input logic                                         rd_busy_reg,
    input logic [`ATW_DESC_SLOT_W-1:0]                  rd_slot_reg,
    input logic                                         rd_en,
    input logic [`ATW_DESC_SLOT_W+`ATW_DESC_STRIDE_W-1:0] rd_addr,
    input logic                                         out_valid_reg,
    input logic                                         out_last_reg,
    input logic [`ATW_DESC_SLOT_W-1:0]                  out_slot_reg
);

    localparam int NC = `ATW_NUM_CLASSES;
    localparam int NS = `ATW_DESC_SLOTS;
    localparam int SW = `ATW_DESC_SLOT_W;
    localparam int XW = `ATW_DESC_STRIDE_W;
    localparam int WW = `ATW_DESC_WORD_W;
    localparam int DEPTH = `ATW_CLASS_FIFO_DEPTH;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    function automatic int words_of(int class_index);
        case (class_index)
            `ATW_CLASS_PDELAY: return `ATW_DP_WORDS;
            `ATW_CLASS_SYNC:   return `ATW_DS_WORDS;
            default:           return `ATW_DA_WORDS;
        endcase
    endfunction

    // Shadow state kept from the interface alone
    int                          shadow_queue[NC][$];
    logic [`ATW_DESC_MAX_W-1:0]  shadow_data[NS];
    int                          write_slot;
    logic [`ATW_DESC_MAX_WORDS-1:0] write_words;
    int                          read_slot;
    int                          read_class;
    int                          read_word;
    int                          read_left;
    bit                          read_on;
    bit                          write_on;

    // The level assertion reads a registered copy of the queue sizes, because
    // a queue named in a property is copied whole at every sampling point
    int                          queued[NC] = '{default: 0};

    // Slots under read, from the grant to the last word out
    logic [NS-1:0] under_read;
    always_comb begin
        under_read = '0;
        if (rd_busy_reg) under_read[rd_slot_reg] = 1'b1;
        if (out_valid_reg && out_last_reg) under_read[out_slot_reg] = 1'b1;
    end

    // Follow writes, queue moves and reads
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            for (int c = 0; c < NC; c++) shadow_queue[c].delete();
            write_on <= 0;
            read_on  <= 0;
        end else begin
            if (port_rst) begin
                for (int c = 0; c < NC; c++) shadow_queue[c].delete();
                write_on <= 0;
            end else begin
                // Words land in the open slot, a kept slot holds every word of its class
                if (wr_en) begin
                    assert (write_on && int'(wr_addr[SW+XW-1:XW]) == write_slot)
                    else $error("atw_desc_store: word written outside the open slot");
                    shadow_data[write_slot][int'(s_word_index)*WW+:WW] <= s_word_data;
                end
                if (close) begin
                    assert (write_on)
                    else $error("atw_desc_store: close without an open slot");
                    if (push) begin
                        assert ((write_words | (wr_en ? (1 << s_word_index) : 0)) ==
                                (1 << words_of(s_class)) - 1)
                        else $error("atw_desc_store: slot %0d kept with words %b of class %0d written",
                                    write_slot, write_words, s_class);
                        shadow_queue[s_class].push_back(write_slot);
                    end
                    write_on <= 0;
                end
                if (open) begin
                    write_on    <= 1;
                    write_slot  <= alloc_slot;
                    write_words <= '0;
                end else if (wr_en) begin
                    write_words[s_word_index] <= 1'b1;
                end
            end
            if (read_on && wr_en) begin
                assert (int'(wr_addr[SW+XW-1:XW]) != read_slot)
                else $error("atw_desc_store: write to slot %0d while it is read", read_slot);
            end
            if (|desc_word_valid) begin
                assert (read_on)
                else $error("atw_desc_store: word out with no read in progress");
                assert (desc_word_valid[read_class])
                else $error("atw_desc_store: word out for class %0b, read of class %0d",
                            desc_word_valid, read_class);
                assert (desc_word_last == (read_left == 1))
                else $error("atw_desc_store: last word flag wrong, %0d words left", read_left);
                if (!desc_word_drop) begin
                    assert (desc_word_data == shadow_data[read_slot][read_word*WW+:WW])
                    else $error("atw_desc_store: slot %0d word %0d read %h, written %h", read_slot,
                                read_word, desc_word_data, shadow_data[read_slot][read_word*WW+:WW]);
                end
                read_word <= read_word + 1;
                read_left <= read_left - 1;
                if (desc_word_last) read_on <= 0;
            end
            // A grant in the cycle of the last word starts the next read
            for (int c = 0; c < NC; c++) begin
                if (desc_grant[c]) begin
                    assert (shadow_queue[c].size() > 0)
                    else $error("atw_desc_store: class %0d granted while its queue is empty", c);
                    if (shadow_queue[c].size() > 0) begin
                        read_slot <= shadow_queue[c].pop_front();
                        read_class <= c;
                        read_word <= 0;
                        read_left <= words_of(c);
                        read_on <= 1;
                    end
                end
            end
        end

        // Copy the queue sizes after the update
        for (int c = 0; c < NC; c++) queued[c] <= shadow_queue[c].size();
    end

    // The head slot of a granted class is the oldest one written
    generate
        for (genvar c = 0; c < NC; c++) begin : g_class
            assert property (level_reg[c*3+:3] == 3'(queued[c]))
            else $error("atw_desc_store: class %0d level %0d, %0d queued", c, level_reg[c*3+:3],
                        queued[c]);
            assert property (level_reg[c*3+:3] <= DEPTH)
            else $error("atw_desc_store: class %0d level above the depth", c);
            assert property (desc_grant[c] |-> desc_req[c])
            else $error("atw_desc_store: class %0d granted without a request", c);
        end
    endgenerate

    assert property ($onehot0(desc_grant))
    else $error("atw_desc_store: more than one class granted");

    // A grant comes only with the read port free and no port reset
    assert property (|desc_grant |-> !rd_busy_reg && !port_rst)
    else $error("atw_desc_store: grant while the read port is busy");

    // Words of a descriptor come out on consecutive cycles
    assert property (out_valid_reg && !out_last_reg |=> out_valid_reg)
    else $error("atw_desc_store: gap inside a descriptor read");

    // No write lands in a slot under read
    assert property (wr_en |-> !under_read[wr_addr[SW+XW-1:XW]])
    else $error("atw_desc_store: write to slot %0d under read", wr_addr[SW+XW-1:XW]);
    assert property (wr_busy_reg |-> !free_reg[wr_slot_reg])
    else $error("atw_desc_store: write to free slot %0d", wr_slot_reg);
    assert property (rd_en && !(|desc_grant) |-> rd_busy_reg && (rd_addr[SW+XW-1:XW] == rd_slot_reg))
    else $error("atw_desc_store: read outside the slot under read");

    // Every slot is in exactly one place: free, queued, being written or under read
    logic [7:0] place_count[NS];
    always_comb begin
        for (int s = 0; s < NS; s++) place_count[s] = 8'(free_reg[s]) + 8'(under_read[s]);
        if (wr_busy_reg) place_count[wr_slot_reg] += 8'd1;
        for (int c = 0; c < NC; c++) begin
            for (int i = 0; i < DEPTH; i++) begin
                if (i < int'(level_reg[c*3+:3])) begin
                    place_count[queue_reg[(c*DEPTH+((int'(head_reg[c*2+:2])+i)%DEPTH))*SW+:SW]] += 8'd1;
                end
            end
        end
    end

    // Reduce the counts to public flags, which the properties sample in place
    // of the count array
    logic [NS-1:0] placed_once /*verilator public_flat_rd*/;
    always_comb begin
        for (int s = 0; s < NS; s++) placed_once[s] = place_count[s] == 8'd1;
    end

    generate
        for (genvar s = 0; s < NS; s++) begin : g_slot
            assert property (placed_once[s])
            else $error("atw_desc_store: slot %0d is in %0d places", s, place_count[s]);
        end
    endgenerate

    // A descriptor only goes out whole or dropped, a drop is flagged with the last word
    assert property (desc_word_drop |-> desc_word_last)
    else $error("atw_desc_store: drop flag without the last word");

endmodule

bind atw_desc_store atw_desc_store_chk u_atw_desc_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_rst       (port_rst),
    .port_epoch     (port_epoch),
    .open           (open),
    .close          (close),
    .push           (push),
    .s_class        (s_class),
    .s_word_index   (s_word_index),
    .s_word_data    (s_word_data),
    .alloc_slot     (alloc_slot),
    .desc_req       (desc_req),
    .desc_grant     (desc_grant),
    .desc_word_valid(desc_word_valid),
    .desc_word_data (desc_word_data),
    .desc_word_last (desc_word_last),
    .desc_word_drop (desc_word_drop),
    .free_reg       (free_reg),
    .queue_reg      (queue_reg),
    .head_reg       (head_reg),
    .level_reg      (level_reg),
    .wr_busy_reg    (wr_busy_reg),
    .wr_slot_reg    (wr_slot_reg),
    .wr_en          (wr_en),
    .wr_addr        ({wr_slot_reg, s_word_index}),
    .rd_busy_reg    (rd_busy_reg),
    .rd_slot_reg    (rd_slot_reg),
    .rd_en          (ram_rd_en),
    .rd_addr        (ram_rd_addr),
    .out_valid_reg  (out_valid_reg),
    .out_last_reg   (out_last_reg),
    .out_slot_reg   (out_slot_reg)
);
