// Port descriptor store

`include "atw_defs.vh"

module atw_desc_store #(
    parameter NUM_DOMAINS = 4
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                port_rst,
    input wire [            `ATW_EPOCH_W-1:0] port_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_epoch,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,
    input wire [             NUM_DOMAINS-1:0] dom_stepped,
    input wire [             NUM_DOMAINS-1:0] dom_rst_rise,

    // Parser side: a slot is opened at sof, written word by word and closed
    // into a class queue or back to the free list
    output wire [  `ATW_NUM_CLASSES-1:0] class_room,
    input  wire                          s_open,
    output wire                          s_open_accept,
    input  wire                          s_word_valid,
    input  wire [`ATW_DESC_STRIDE_W-1:0] s_word_index,
    input  wire [  `ATW_DESC_WORD_W-1:0] s_word_data,
    input  wire [        `ATW_DOM_W-1:0] s_word_dom,
    input  wire                          s_close,
    input  wire                          s_keep,
    input  wire [                   1:0] s_class,

    // Engine side, one request and grant per class
    output wire [`ATW_NUM_CLASSES-1:0] desc_valid,
    input  wire [`ATW_NUM_CLASSES-1:0] desc_req,
    output wire [`ATW_NUM_CLASSES-1:0] desc_grant,
    output wire [`ATW_NUM_CLASSES-1:0] desc_word_valid,
    output wire [`ATW_DESC_WORD_W-1:0] desc_word_data,
    output wire                        desc_word_last,
    output wire                        desc_word_drop,

    // With word 0: the domain's step or reset epoch advanced since the frame
    // started, and the epoch to carry in its place
    output wire                    desc_step_moved,
    output wire                    desc_dom_moved,
    output wire [`ATW_EPOCH_W-1:0] desc_step_epoch,
    output wire [`ATW_EPOCH_W-1:0] desc_dom_epoch,

    output wire epoch_drop
);

    localparam NC = `ATW_NUM_CLASSES;
    localparam NS = `ATW_DESC_SLOTS;
    localparam SW = `ATW_DESC_SLOT_W;
    localparam XW = `ATW_DESC_STRIDE_W;
    localparam WW = `ATW_DESC_WORD_W;
    localparam EW = `ATW_EPOCH_W;
    localparam ND = NUM_DOMAINS;
    localparam DMW = `ATW_DOM_W;
    localparam DEPTH = `ATW_CLASS_FIFO_DEPTH;
    localparam PTR_W = $clog2(DEPTH);
    localparam LEVEL_W = $clog2(DEPTH + 1);
    localparam CW = (NC > 1) ? $clog2(NC) : 1;

    // Last word index of a class
    function [XW-1:0] last_word;
        input [1:0] class_index;
        begin
            case (class_index)
                `ATW_CLASS_PDELAY: last_word = `ATW_DP_WORDS - 1;
                `ATW_CLASS_SYNC:   last_word = `ATW_DS_WORDS - 1;
                default:           last_word = `ATW_DA_WORDS - 1;
            endcase
        end
    endfunction

    // Flag of one domain
    function dom_flag;
        input [ND-1:0] flags;
        input [DMW-1:0] dom_index;
        integer d;
        begin
            dom_flag = 1'b0;
            for (d = 0; d < ND; d = d + 1) begin
                if (dom_index == d[DMW-1:0]) begin
                    dom_flag = flags[d];
                end
            end
        end
    endfunction

    // Epoch of one domain
    function [EW-1:0] dom_field;
        input [ND*EW-1:0] epochs;
        input [DMW-1:0] dom_index;
        integer d;
        begin
            dom_field = epochs[0+:EW];
            for (d = 1; d < ND; d = d + 1) begin
                if (dom_index == d[DMW-1:0]) begin
                    dom_field = epochs[d*EW+:EW];
                end
            end
        end
    endfunction

    // Slot state
    reg     [         NS-1:0] free_reg;
    reg     [         NS-1:0] free_next;
    reg     [NC*DEPTH*SW-1:0] queue_reg;
    reg     [NC*DEPTH*SW-1:0] queue_next;
    reg     [   NC*PTR_W-1:0] head_reg;
    reg     [   NC*PTR_W-1:0] head_next;
    reg     [ NC*LEVEL_W-1:0] level_reg;
    reg     [ NC*LEVEL_W-1:0] level_next;

    // Slot under write
    reg                       wr_busy_reg;
    reg                       wr_busy_next;
    reg     [         SW-1:0] wr_slot_reg;
    reg     [         SW-1:0] wr_slot_next;

    // Epoch advances per domain for the slot under write, and per slot once
    // word 0 names its domain
    reg     [         ND-1:0] wr_step_moved_reg;
    reg     [         ND-1:0] wr_step_moved_next;
    reg     [         ND-1:0] wr_dom_moved_reg;
    reg     [         ND-1:0] wr_dom_moved_next;
    reg     [         NS-1:0] slot_step_moved_reg;
    reg     [         NS-1:0] slot_step_moved_next;
    reg     [         NS-1:0] slot_dom_moved_reg;
    reg     [         NS-1:0] slot_dom_moved_next;
    reg     [     NS*DMW-1:0] slot_dom_reg;
    reg     [     NS*DMW-1:0] slot_dom_next;
    reg                       out_step_moved_reg;
    reg                       out_dom_moved_reg;
    reg     [         EW-1:0] out_step_epoch_reg;
    reg     [         EW-1:0] out_dom_epoch_reg;
    wire    [        DMW-1:0] head_dom;
    wire    [         EW-1:0] head_step_epoch;
    wire    [         EW-1:0] head_dom_epoch;
    integer                   s;

    // Read sequencer and output word
    reg                       rd_busy_reg;
    reg                       rd_busy_next;
    reg     [         SW-1:0] rd_slot_reg;
    reg     [         SW-1:0] rd_slot_next;
    reg     [            1:0] rd_class_reg;
    reg     [            1:0] rd_class_next;
    reg     [         XW-1:0] rd_word_reg;
    reg     [         XW-1:0] rd_word_next;
    reg                       out_valid_reg;
    reg                       out_last_reg;
    reg     [            1:0] out_class_reg;
    reg     [         SW-1:0] out_slot_reg;
    reg     [         EW-1:0] rd_epoch_reg;
    reg     [         EW-1:0] rd_epoch_next;
    reg                       rd_stale_reg;
    reg                       rd_stale_next;

    reg                       ram_rd_en;
    reg     [      SW+XW-1:0] ram_rd_addr;
    reg                       ram_rd_last;
    reg     [            1:0] ram_rd_class;
    reg     [         SW-1:0] ram_rd_slot;

    wire    [         NC-1:0] arb_req;
    wire    [         NC-1:0] arb_grant;
    wire    [         CW-1:0] arb_index;
    wire                      arb_valid;
    wire                      grant;
    reg                       offer_valid_reg;
    reg                       offer_valid_next;
    reg     [         NC-1:0] offer_reg;
    reg     [         NC-1:0] offer_next;
    reg     [         CW-1:0] offer_index_reg;
    reg     [         CW-1:0] offer_index_next;
    wire    [         SW-1:0] head_slot;
    wire                      alloc_found;
    wire    [         SW-1:0] alloc_slot;
    wire                      close;
    wire                      push;
    wire                      open;
    wire                      wr_en;
    wire                      out_drop;
    wire    [         WW-1:0] ram_rd_data;

    wire    [   NC*PTR_W-1:0] tail;
    integer                   c;

    // Room per class
    genvar g;
    generate
        for (g = 0; g < NC; g = g + 1) begin : g_class
            wire [LEVEL_W-1:0] level = level_reg[g*LEVEL_W+:LEVEL_W];
            assign class_room[g]        = (level != DEPTH[LEVEL_W-1:0]);
            assign desc_valid[g]        = (level != {LEVEL_W{1'b0}});
            assign tail[g*PTR_W+:PTR_W] = head_reg[g*PTR_W+:PTR_W] + level[PTR_W-1:0];
        end
    endgenerate

    // Pick a free slot
    atw_pick_lowest #(
        .N      (NS),
        .INDEX_W(SW)
    ) u_alloc (
        .request(free_reg),
        .found  (alloc_found),
        .index  (alloc_slot)
    );

    // Close the open slot into its class when kept and there is room, and
    // open the next one in the same cycle if asked
    assign close         = s_close && wr_busy_reg && !port_rst;
    assign push          = close && s_keep && class_room[s_class];
    assign open          = s_open && (!wr_busy_reg || close) && alloc_found && !port_rst;
    assign wr_en         = s_word_valid && wr_busy_reg && !port_rst;
    assign s_open_accept = open;

    // Pick the class for the next free cycle of the read port from the requests of this cycle.
    // The class granted now still requests, but its read keeps the port busy.
    assign arb_req       = desc_req & desc_valid;

    atw_rr_arb #(
        .N(NC)
    ) u_read_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (arb_req),
        .advance    (offer_valid_next),
        .grant      (arb_grant),
        .grant_index(arb_index),
        .grant_valid(arb_valid)
    );

    always @(*) begin
        offer_valid_next = arb_valid && !rd_busy_next;
        offer_next       = arb_grant;
        offer_index_next = arb_index;
    end

    // Grant from the register, unless a port reset emptied the class meanwhile
    assign grant = offer_valid_reg && ((offer_reg & desc_valid) != {NC{1'b0}}) && !port_rst;
    assign desc_grant = grant ? offer_reg : {NC{1'b0}};
    assign head_slot  = queue_reg[({30'd0, offer_index_reg} * DEPTH + {30'd0, head_reg[offer_index_reg*PTR_W+:PTR_W]}) * SW+:SW];

    // Issue one read per cycle from the grant to the last word
    always @(*) begin
        rd_busy_next  = rd_busy_reg;
        rd_slot_next  = rd_slot_reg;
        rd_class_next = rd_class_reg;
        rd_word_next  = rd_word_reg;
        rd_epoch_next = rd_epoch_reg;
        rd_stale_next = rd_stale_reg || port_rst;
        ram_rd_en     = 1'b0;
        ram_rd_addr   = {rd_slot_reg, rd_word_reg};
        ram_rd_last   = 1'b0;
        ram_rd_class  = rd_class_reg;
        ram_rd_slot   = rd_slot_reg;

        if (grant) begin
            ram_rd_en     = 1'b1;
            ram_rd_addr   = {head_slot, {XW{1'b0}}};
            ram_rd_last   = (last_word(offer_index_reg) == {XW{1'b0}});
            ram_rd_class  = offer_index_reg;
            ram_rd_slot   = head_slot;
            rd_busy_next  = !ram_rd_last;
            rd_slot_next  = head_slot;
            rd_class_next = offer_index_reg;
            rd_word_next  = {{(XW - 1) {1'b0}}, 1'b1};
            rd_epoch_next = port_epoch;
            rd_stale_next = 1'b0;
        end else if (rd_busy_reg) begin
            ram_rd_en    = 1'b1;
            ram_rd_last  = (rd_word_reg == last_word(rd_class_reg));
            rd_busy_next = !ram_rd_last;
            rd_word_next = rd_word_reg + 1'b1;
        end
    end

    // Keep the slot under write
    always @(*) begin
        wr_busy_next = wr_busy_reg;
        wr_slot_next = wr_slot_reg;

        if (port_rst) begin
            wr_busy_next = 1'b0;
        end else if (open) begin
            wr_busy_next = 1'b1;
            wr_slot_next = alloc_slot;
        end else if (close) begin
            wr_busy_next = 1'b0;
        end
    end

    // Record epoch advances of each waiting descriptor's domain
    always @(*) begin
        wr_step_moved_next   = wr_step_moved_reg | dom_stepped;
        wr_dom_moved_next    = wr_dom_moved_reg | dom_rst_rise;
        slot_dom_next        = slot_dom_reg;
        slot_step_moved_next = slot_step_moved_reg;
        slot_dom_moved_next  = slot_dom_moved_reg;

        for (s = 0; s < NS; s = s + 1) begin
            slot_step_moved_next[s] = slot_step_moved_reg[s] ||
                dom_flag(dom_stepped, slot_dom_reg[s*DMW+:DMW]);
            slot_dom_moved_next[s] = slot_dom_moved_reg[s] ||
                dom_flag(dom_rst_rise, slot_dom_reg[s*DMW+:DMW]);
        end

        // Hand the flags of the message's domain to the slot with word 0
        if (wr_en && (s_word_index == {XW{1'b0}})) begin
            slot_dom_next[wr_slot_reg*DMW+:DMW] = s_word_dom;
            slot_step_moved_next[wr_slot_reg]   = dom_flag(wr_step_moved_next, s_word_dom);
            slot_dom_moved_next[wr_slot_reg]    = dom_flag(wr_dom_moved_next, s_word_dom);
        end

        // The parser takes the step epoch in the cycle before it can open a
        // slot and the reset epochs in that cycle, so a step in the open cycle
        // counts and a domain reset does not. A later open leaves out fewer
        // advances than a wrap, which the epoch compare of the engine sees.
        if (open) begin
            wr_step_moved_next = dom_stepped;
            wr_dom_moved_next  = {ND{1'b0}};
        end
    end

    // Move slots between the free list and the class queues
    always @(*) begin
        free_next  = free_reg;
        queue_next = queue_reg;
        head_next  = head_reg;
        level_next = level_reg;

        if (port_rst) begin
            // Keep the slot under read out of the free list until its last word is read
            free_next  = {NS{1'b1}};
            head_next  = {(NC * PTR_W) {1'b0}};
            level_next = {(NC * LEVEL_W) {1'b0}};
            if (rd_busy_reg) begin
                free_next[rd_slot_reg] = 1'b0;
            end
            if (out_valid_reg && !out_last_reg) begin
                free_next[out_slot_reg] = 1'b0;
            end
        end else begin
            if (open) begin
                free_next[alloc_slot] = 1'b0;
            end
            if (close && !push) begin
                free_next[wr_slot_reg] = 1'b1;
            end
            if (out_valid_reg && out_last_reg) begin
                free_next[out_slot_reg] = 1'b1;
            end

            for (c = 0; c < NC; c = c + 1) begin
                if (push && s_class == c[1:0]) begin
                    queue_next[(c*DEPTH+{{(32-PTR_W) {1'b0}}, tail[c*PTR_W+:PTR_W]})*SW+:SW] = wr_slot_reg;
                end
                if (desc_grant[c]) begin
                    head_next[c*PTR_W+:PTR_W] = head_reg[c*PTR_W+:PTR_W] + 1'b1;
                end
                if ((push && s_class == c[1:0]) && !desc_grant[c]) begin
                    level_next[c*LEVEL_W+:LEVEL_W] = level_reg[c*LEVEL_W+:LEVEL_W] + 1'b1;
                end else if (!(push && s_class == c[1:0]) && desc_grant[c]) begin
                    level_next[c*LEVEL_W+:LEVEL_W] = level_reg[c*LEVEL_W+:LEVEL_W] - 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            free_reg        <= {NS{1'b1}};
            head_reg        <= {(NC * PTR_W) {1'b0}};
            level_reg       <= {(NC * LEVEL_W) {1'b0}};
            wr_busy_reg     <= 1'b0;
            wr_slot_reg     <= {SW{1'b0}};
            rd_busy_reg     <= 1'b0;
            rd_slot_reg     <= {SW{1'b0}};
            rd_class_reg    <= 2'd0;
            rd_word_reg     <= {XW{1'b0}};
            rd_epoch_reg    <= {EW{1'b0}};
            rd_stale_reg    <= 1'b0;
            offer_valid_reg <= 1'b0;
            offer_reg       <= {NC{1'b0}};
            offer_index_reg <= {CW{1'b0}};
            out_valid_reg   <= 1'b0;
            out_last_reg    <= 1'b0;
            out_class_reg   <= 2'd0;
            out_slot_reg    <= {SW{1'b0}};
        end else begin
            free_reg        <= free_next;
            head_reg        <= head_next;
            level_reg       <= level_next;
            wr_busy_reg     <= wr_busy_next;
            wr_slot_reg     <= wr_slot_next;
            rd_busy_reg     <= rd_busy_next;
            rd_slot_reg     <= rd_slot_next;
            rd_class_reg    <= rd_class_next;
            rd_word_reg     <= rd_word_next;
            rd_epoch_reg    <= rd_epoch_next;
            rd_stale_reg    <= rd_stale_next;
            offer_valid_reg <= offer_valid_next;
            offer_reg       <= offer_next;
            offer_index_reg <= offer_index_next;
            out_valid_reg   <= ram_rd_en;
            out_last_reg    <= ram_rd_last;
            out_class_reg   <= ram_rd_class;
            out_slot_reg    <= ram_rd_slot;
        end
    end

    // Offer the domain's present epochs with the top bit inverted, half a wrap
    // away, so that the engine sees the descriptor as stale however often the
    // epoch advanced. They are taken at the grant so that no epoch input
    // reaches the word output in the same cycle.
    assign head_dom        = slot_dom_reg[head_slot*DMW+:DMW];
    assign head_step_epoch = dom_field(dom_step_epoch, head_dom);
    assign head_dom_epoch  = dom_field(dom_epoch, head_dom);

    // Keep the epoch flags
    always @(posedge clk) begin
        if (!rst_n) begin
            wr_step_moved_reg   <= {ND{1'b0}};
            wr_dom_moved_reg    <= {ND{1'b0}};
            slot_step_moved_reg <= {NS{1'b0}};
            slot_dom_moved_reg  <= {NS{1'b0}};
            slot_dom_reg        <= {(NS * DMW) {1'b0}};
            out_step_moved_reg  <= 1'b0;
            out_dom_moved_reg   <= 1'b0;
            out_step_epoch_reg  <= {EW{1'b0}};
            out_dom_epoch_reg   <= {EW{1'b0}};
        end else begin
            wr_step_moved_reg   <= wr_step_moved_next;
            wr_dom_moved_reg    <= wr_dom_moved_next;
            slot_step_moved_reg <= slot_step_moved_next;
            slot_dom_moved_reg  <= slot_dom_moved_next;
            slot_dom_reg        <= slot_dom_next;
            out_step_moved_reg  <= grant && slot_step_moved_next[head_slot];
            out_dom_moved_reg   <= grant && slot_dom_moved_next[head_slot];
            out_step_epoch_reg  <= {!head_step_epoch[EW-1], head_step_epoch[EW-2:0]};
            out_dom_epoch_reg   <= {!head_dom_epoch[EW-1], head_dom_epoch[EW-2:0]};
        end
    end

    assign desc_step_moved = out_step_moved_reg;
    assign desc_dom_moved  = out_dom_moved_reg;
    assign desc_step_epoch = out_step_epoch_reg;
    assign desc_dom_epoch  = out_dom_epoch_reg;

    // Datapath without reset
    always @(posedge clk) begin
        queue_reg <= queue_next;
    end

    atw_ram_2p #(
        .WIDTH      (WW),
        .DEPTH      (NS << XW),
        .FORCE_MACRO(1)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr({wr_slot_reg, s_word_index}),
        .wr_data(s_word_data),
        .rd_en  (ram_rd_en),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data)
    );

    // A port reset or epoch change during the read drops the descriptor
    assign out_drop = rd_stale_reg || port_rst || (port_epoch != rd_epoch_reg);

    generate
        for (g = 0; g < NC; g = g + 1) begin : g_word
            assign desc_word_valid[g] = out_valid_reg && (out_class_reg == g);
        end
    endgenerate

    assign desc_word_data = ram_rd_data;
    assign desc_word_last = out_last_reg;
    assign desc_word_drop = out_valid_reg && out_last_reg && out_drop;
    assign epoch_drop     = desc_word_drop;

endmodule
