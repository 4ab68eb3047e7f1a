// Port TX body memory

`include "atw_defs.vh"

module atw_tx_store (
    input wire clk,
    input wire rst_n,
    input wire port_rst,

    input  wire [           `ATW_NUM_ENGINES-1:0] s_valid,
    input  wire [`ATW_NUM_ENGINES*`ATW_BWR_W-1:0] s_data,
    output reg  [           `ATW_NUM_ENGINES-1:0] s_ready,

    output wire [`ATW_NUM_TXQ-1:0] line_full,

    input  wire                       take,
    input  wire [                2:0] take_line,
    output wire [`ATW_TXB_SLOT_W-1:0] take_slot,
    input  wire [   `ATW_NUM_TXQ-1:0] drop,
    input  wire                       build_done,

    input  wire                                        rd_en,
    input  wire [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] rd_addr,
    output wire [                 `ATW_TXB_DATA_W-1:0] rd_data
);

    localparam NE = `ATW_NUM_ENGINES;
    localparam NQ = `ATW_NUM_TXQ;
    localparam NS = `ATW_TXB_SLOTS;
    localparam SW = `ATW_TXB_SLOT_W;
    localparam XW = `ATW_TXB_INDEX_W;
    localparam WW = `ATW_BWR_W;

    // Slot and line state
    reg     [   NS-1:0] used_reg;
    reg     [   NS-1:0] used_next;
    reg     [   NQ-1:0] open_reg;
    reg     [   NQ-1:0] open_next;
    reg     [   NQ-1:0] full_reg;
    reg     [   NQ-1:0] full_next;
    reg     [NQ*SW-1:0] slot_reg;
    reg     [NQ*SW-1:0] slot_next;
    reg                 hold_reg;
    reg                 hold_next;
    reg     [   SW-1:0] hold_slot_reg;
    reg     [   SW-1:0] hold_slot_next;

    // Engine offered the write port, chosen in the cycle before
    reg     [   NE-1:0] offer_reg;
    reg     [   NE-1:0] offer_next;

    // Granted word
    reg                 write;
    reg     [   WW-1:0] word;
    reg     [      2:0] line;
    reg     [   SW-1:0] slot;
    reg     [SW+XW-1:0] wr_addr;
    wire                free_found;
    wire    [   SW-1:0] free_slot;

    integer             e;
    integer             q;

    assign line_full = full_reg;
    assign take_slot = slot_reg[take_line*SW+:SW];

    atw_pick_lowest #(
        .N(NS)
    ) u_free (
        .request(~used_reg),
        .found  (free_found),
        .index  (free_slot)
    );

    // Offer the next cycle to the lowest waiting engine, take and drop words while the port is in reset
    always @(*) begin
        offer_next = {NE{1'b0}};
        for (e = NE - 1; e >= 0; e = e - 1) begin
            if (s_valid[e]) begin
                offer_next    = {NE{1'b0}};
                offer_next[e] = 1'b1;
            end
        end

        s_ready = port_rst ? {NE{1'b1}} : offer_reg;
        word    = s_data[0+:WW];
        write   = 1'b0;
        for (e = 0; e < NE; e = e + 1) begin
            if (offer_reg[e]) begin
                word  = s_data[e*WW+:WW];
                write = s_valid[e] && !port_rst;
            end
        end
        line    = word[`ATW_W_LINE];

        // The first word of a body opens a free slot for its line
        slot    = (word[`ATW_W_INDEX] == {XW{1'b0}}) ? free_slot : slot_reg[line*SW+:SW];
        wr_addr = {slot, word[`ATW_W_INDEX]};
    end

    // Open, fill, hand over and free slots
    always @(*) begin
        used_next      = used_reg;
        open_next      = open_reg;
        full_next      = full_reg;
        slot_next      = slot_reg;
        hold_next      = hold_reg;
        hold_slot_next = hold_slot_reg;

        if (build_done && hold_reg) begin
            hold_next                = 1'b0;
            used_next[hold_slot_reg] = 1'b0;
        end

        for (q = 0; q < NQ; q = q + 1) begin
            if (drop[q] && open_reg[q]) begin
                used_next[slot_reg[q*SW+:SW]] = 1'b0;
                open_next[q]                  = 1'b0;
                full_next[q]                  = 1'b0;
            end
        end

        if (take && open_reg[take_line]) begin
            hold_next            = 1'b1;
            hold_slot_next       = slot_reg[take_line*SW+:SW];
            open_next[take_line] = 1'b0;
            full_next[take_line] = 1'b0;
        end

        if (write && word[`ATW_W_INDEX] == {XW{1'b0}}) begin
            used_next[slot]        = 1'b1;
            open_next[line]        = 1'b1;
            slot_next[line*SW+:SW] = slot;
        end
        if (write && word[`ATW_W_LAST]) begin
            full_next[line] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            used_reg      <= {NS{1'b0}};
            open_reg      <= {NQ{1'b0}};
            full_reg      <= {NQ{1'b0}};
            slot_reg      <= {NQ * SW{1'b0}};
            hold_reg      <= 1'b0;
            hold_slot_reg <= {SW{1'b0}};
            offer_reg     <= {NE{1'b0}};
        end else begin
            used_reg      <= used_next;
            open_reg      <= open_next;
            full_reg      <= full_next;
            slot_reg      <= slot_next;
            hold_reg      <= hold_next;
            hold_slot_reg <= hold_slot_next;
            offer_reg     <= offer_next;
        end
    end

    atw_ram_2p #(
        .WIDTH      (`ATW_TXB_DATA_W),
        .DEPTH      (NS * `ATW_TXB_WORDS),
        .FORCE_MACRO(1)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write),
        .wr_addr(wr_addr),
        .wr_data(word[`ATW_W_DATA]),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_found = free_found;
    /* verilator lint_on UNUSEDSIGNAL */

endmodule
