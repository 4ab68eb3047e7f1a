// TX body memory checker

`include "atw_defs.vh"

module atw_tx_store_chk (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      port_rst,
    input logic                                      write,
    input logic [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] wr_addr,
    input logic [`ATW_BWR_W-1:0]                     word,
    input logic [`ATW_NUM_TXQ-1:0]                   open_reg,
    input logic [`ATW_NUM_TXQ-1:0]                   full_reg,
    input logic [`ATW_NUM_TXQ*`ATW_TXB_SLOT_W-1:0]   slot_reg,
    input logic [`ATW_TXB_SLOTS-1:0]                 used_reg,
    input logic                                      hold_reg,
    input logic [`ATW_TXB_SLOT_W-1:0]                hold_slot_reg,
    input logic                                      free_found,
    input logic                                      take,
    input logic [2:0]                                take_line,
    input logic [`ATW_NUM_TXQ-1:0]                   drop,
    input logic                                      build_done,
    input logic                                      rd_en,
    input logic [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] rd_addr,
    input logic [`ATW_TXB_DATA_W-1:0]                rd_data
);

    localparam NQ = `ATW_NUM_TXQ;
    localparam NS = `ATW_TXB_SLOTS;
    localparam SW = `ATW_TXB_SLOT_W;
    localparam XW = `ATW_TXB_INDEX_W;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n || port_rst);

    logic [SW-1:0] wr_slot;
    logic [XW-1:0] wr_index;
    logic [2:0]    wr_line /*verilator public_flat_rd*/;
    logic [SW-1:0] line_slot;
    logic [NQ-1:0] owner_hit;

    assign wr_slot   = wr_addr[SW+XW-1:XW];
    assign wr_index  = wr_addr[XW-1:0];
    assign wr_line   = word[`ATW_W_LINE];
    assign line_slot = slot_reg[wr_line*SW+:SW];

    // Lines other than the writer's that own the written slot
    always_comb begin
        for (int q = 0; q < NQ; q++) begin
            owner_hit[q] = open_reg[q] && (q != int'(wr_line)) && (slot_reg[q*SW+:SW] == wr_slot);
        end
    end

    // A slot is never written while the builder holds it or another line owns it
    a_no_write_held: assert property (write |-> !(hold_reg && wr_slot == hold_slot_reg))
        else $error("atw_tx_store: write to slot %0d held by the builder", wr_slot);
    a_no_write_other: assert property (write |-> owner_hit == '0)
        else $error("atw_tx_store: write to slot %0d owned by another line", wr_slot);

    // Copy free_found to a public net, so the property does not sample the
    // encoder table that Verilator would fold in
    logic free_flag /*verilator public_flat_rd*/;

    assign free_flag = free_found;

    // A body opens a free slot and then stays in it, in order, once per request
    a_open_free: assert property (write && wr_index == '0 |-> free_flag && !used_reg[wr_slot] && !open_reg[wr_line])
        else $error("atw_tx_store: line %0d opened a slot that is not free", wr_line);
    a_same_slot: assert property (write && wr_index != '0 |-> open_reg[wr_line] && !full_reg[wr_line] && line_slot == wr_slot)
        else $error("atw_tx_store: line %0d wrote outside its slot", wr_line);

    // Slots change hands only when their line is full
    a_take_full: assert property (take && open_reg[take_line] |-> full_reg[take_line])
        else $error("atw_tx_store: line %0d taken before its body was written", take_line);
    a_drop_full: assert property ((drop & open_reg & ~full_reg) == '0)
        else $error("atw_tx_store: line dropped before its body was written");
    a_take_idle: assert property (take |-> !hold_reg || build_done)
        else $error("atw_tx_store: builder took a request while it held a slot");

    // Every used slot belongs to exactly one line or to the builder
    logic [NS-1:0] owned;
    logic          owned_twice;

    always_comb begin
        owned = '0;
        owned_twice = 1'b0;
        for (int q = 0; q < NQ; q++) begin
            if (open_reg[q]) begin
                owned_twice |= owned[slot_reg[q*SW+:SW]];
                owned[slot_reg[q*SW+:SW]] = 1'b1;
            end
        end
        if (hold_reg) begin
            owned_twice |= owned[hold_slot_reg];
            owned[hold_slot_reg] = 1'b1;
        end
    end

    a_owned_once: assert property (!owned_twice && owned == used_reg)
        else $error("atw_tx_store: slot ownership %b does not match the used slots %b", owned, used_reg);

    // The builder reads its own slot and gets what was written for that request
    logic [`ATW_TXB_DATA_W-1:0] shadow[NS*`ATW_TXB_WORDS];
    logic                       read_check;
    logic [SW+XW-1:0]           read_addr;

    // Keep the word read from the shadow, with a write to the same address in
    // that edge, so the property never names the shadow array, which would be
    // copied whole at every sampling point
    logic [`ATW_TXB_DATA_W-1:0] read_expected;

    always_ff @(posedge clk) begin
        if (write) shadow[wr_addr] <= word[`ATW_W_DATA];
        read_check <= rst_n && !port_rst && rd_en;
        read_addr  <= rd_addr;
        read_expected <= (write && wr_addr == rd_addr) ? word[`ATW_W_DATA] : shadow[rd_addr];
    end

    a_read_held: assert property (rd_en |-> hold_reg && rd_addr[SW+XW-1:XW] == hold_slot_reg)
        else $error("atw_tx_store: builder read slot %0d that it does not hold", rd_addr[SW+XW-1:XW]);
    a_read_data: assert property (read_check |-> rd_data == read_expected)
        else $error("atw_tx_store: slot word %0d read back as %h, written %h", read_addr, rd_data, read_expected);

endmodule

bind atw_tx_store atw_tx_store_chk u_atw_tx_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_rst     (port_rst),
    .write        (write),
    .wr_addr      (wr_addr),
    .word         (word),
    .open_reg     (open_reg),
    .full_reg     (full_reg),
    .slot_reg     (slot_reg),
    .used_reg     (used_reg),
    .hold_reg     (hold_reg),
    .hold_slot_reg(hold_slot_reg),
    .free_found   (free_found),
    .take         (take),
    .take_line    (take_line),
    .drop         (drop),
    .build_done   (build_done),
    .rd_en        (rd_en),
    .rd_addr      (rd_addr),
    .rd_data      (rd_data)
);

// Body writer of an engine
module atw_tx_stage_chk (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic busy,
    input logic m_valid,
    input logic m_ready,
    input logic [`ATW_BWR_W-1:0] m_data
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // An engine posts a body only to a free writer
    a_load_free: assert property (load |-> !busy)
        else $error("atw_tx_stage: body posted while the writer was busy");

    // A word is offered until it is taken
    a_word_hold: assert property (m_valid && !m_ready |=> !m_valid || $stable(m_data))
        else $error("atw_tx_stage: body word changed before it was taken");

endmodule

bind atw_tx_stage atw_tx_stage_chk u_atw_tx_stage_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .load   (load),
    .busy   (busy),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
