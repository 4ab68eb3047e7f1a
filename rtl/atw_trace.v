// PathTrace slot store

`include "atw_defs.vh"

module atw_trace #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_rst,

    // Parser side, per port
    input  wire [                  NUM_PORTS-1:0] alloc_req,
    output wire [                  NUM_PORTS-1:0] alloc_grant,
    output wire [NUM_PORTS*`ATW_TRACE_SLOT_W-1:0] alloc_slot,
    input  wire [                  NUM_PORTS-1:0] wr_valid,
    input  wire [NUM_PORTS*`ATW_TRACE_SLOT_W-1:0] wr_slot,
    input  wire [                NUM_PORTS*6-1:0] wr_index,
    input  wire [               NUM_PORTS*64-1:0] wr_data,
    input  wire [                  NUM_PORTS-1:0] done_valid,
    input  wire [NUM_PORTS*`ATW_TRACE_SLOT_W-1:0] done_slot,
    input  wire [                  NUM_PORTS-1:0] done_keep,

    // Builder side, per port
    input  wire [                  NUM_PORTS-1:0] rd_valid,
    output wire [                  NUM_PORTS-1:0] rd_ready,
    input  wire [      NUM_PORTS*`ATW_PORT_W-1:0] rd_port,
    input  wire [NUM_PORTS*`ATW_TRACE_SLOT_W-1:0] rd_slot,
    input  wire [                NUM_PORTS*6-1:0] rd_index,
    output reg  [                  NUM_PORTS-1:0] rsp_valid,
    output reg  [               NUM_PORTS*64-1:0] rsp_data,
    input  wire [                  NUM_PORTS-1:0] hold_valid,
    input  wire [      NUM_PORTS*`ATW_PORT_W-1:0] hold_port,
    input  wire [NUM_PORTS*`ATW_TRACE_SLOT_W-1:0] hold_slot,
    input  wire [                  NUM_PORTS-1:0] hold_set,

    // Posted Announce requests, per port
    input wire [                  NUM_PORTS-1:0] post_valid,
    input wire [      NUM_PORTS*`ATW_PORT_W-1:0] post_port,
    input wire [NUM_PORTS*`ATW_TRACE_SLOT_W-1:0] post_slot,

    // BMCA side
    input wire                         bm_valid,
    input wire [      `ATW_PORT_W-1:0] bm_port,
    input wire [`ATW_TRACE_SLOT_W-1:0] bm_slot,
    input wire [       `ATW_DOM_W-1:0] bm_dom,
    input wire                         bm_commit
);

    localparam NP = NUM_PORTS;
    localparam ND = `ATW_MAX_DOMAINS;
    localparam PW = `ATW_PORT_W;
    localparam SLOT_W = `ATW_TRACE_SLOT_W;
    localparam SPAN = 1 << SLOT_W;

    // Slots per store, one for every holder that can name a slot of one store at once
    localparam PARSE_HOLDS = 1;
    localparam QUEUE_HOLDS = `ATW_CLASS_FIFO_DEPTH;
    localparam BMCA_HOLDS = 2;
    localparam SLOTS = PARSE_HOLDS + QUEUE_HOLDS + BMCA_HOLDS + NUM_DOMAINS + 2 * NUM_PORTS;
    localparam [SLOT_W:0] SLOT_LIMIT = SLOTS[SLOT_W:0];
    localparam INDEX_W = 6;
    localparam ENTRY_W = 64;
    localparam ADDR_W = SLOT_W + INDEX_W;
    localparam RAM_DEPTH = SLOTS * 64;
    localparam RAM_ADDR_W = $clog2(RAM_DEPTH);
    localparam WBUF_W = ADDR_W + ENTRY_W;
    localparam ARB_W = (NP > 1) ? $clog2(NP) : 1;
    localparam [PW:0] NP_LIMIT = NP[PW:0];
    localparam NM = `ATW_MAX_PORTS * SPAN;

    // Take the port resets through a register, so that no path of the unit starts at them
    reg [NUM_PORTS-1:0] port_rst_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            port_rst_reg <= {NUM_PORTS{1'b1}};
        end else begin
            port_rst_reg <= port_rst;
        end
    end

    genvar g;
    integer                 p;
    integer                 d;
    integer                 b;
    integer                 q;
    integer                 step;

    // Slot state
    reg     [       NM-1:0] parse_reg;
    reg     [       NM-1:0] parse_next;
    reg     [       NM-1:0] desc_reg;
    reg     [       NM-1:0] desc_next;
    reg     [       ND-1:0] commit_valid_reg;
    reg     [       ND-1:0] commit_valid_next;
    reg     [    ND*PW-1:0] commit_port_reg;
    reg     [    ND*PW-1:0] commit_port_next;
    reg     [ND*SLOT_W-1:0] commit_slot_reg;
    reg     [ND*SLOT_W-1:0] commit_slot_next;
    reg     [       NP-1:0] hold_valid_reg;
    reg     [       NP-1:0] hold_valid_next;
    reg     [    NP*PW-1:0] hold_port_reg;
    reg     [    NP*PW-1:0] hold_port_next;
    reg     [NP*SLOT_W-1:0] hold_slot_reg;
    reg     [NP*SLOT_W-1:0] hold_slot_next;
    reg     [NP*SLOT_W-1:0] alloc_ptr_reg;
    reg     [NP*SLOT_W-1:0] alloc_ptr_next;
    reg     [       NP-1:0] alloc_grant_reg;
    reg     [       NP-1:0] alloc_grant_next;
    reg     [NP*SLOT_W-1:0] alloc_slot_reg;
    reg     [NP*SLOT_W-1:0] alloc_slot_next;

    // Store ownership and read pipeline
    reg     [       NP-1:0] owner_valid_reg;
    reg     [       NP-1:0] owner_valid_next;
    reg     [    NP*PW-1:0] owner_reg;
    reg     [    NP*PW-1:0] owner_next;
    reg     [       NP-1:0] read_reg;
    reg     [       NP-1:0] offer_valid_reg;
    reg     [       NP-1:0] offer_valid_next;
    reg     [       NP-1:0] offer_new_reg;
    reg     [       NP-1:0] offer_new_next;
    reg     [    NP*PW-1:0] offer_reader_reg;
    reg     [    NP*PW-1:0] offer_reader_next;
    reg     [       NP-1:0] rd_ready_reg;
    reg     [       NP-1:0] rd_ready_next;
    reg     [    NP*PW-1:0] reader_reg;
    reg     [       NP-1:0] rsp_valid_next;
    reg     [    NP*64-1:0] rsp_data_next;

    // Derived slot masks
    reg     [       NM-1:0] commit_mask;
    reg     [       NM-1:0] hold_mask;
    reg     [       NM-1:0] hold_in_mask;
    wire    [       NM-1:0] free_mask;
    reg     [   SLOT_W-1:0] candidate;
    reg     [   SLOT_W-1:0] probe;
    reg     [     SLOT_W:0] probe_wide;
    reg     [       NM-1:0] post_mask;
    reg                     found;

    // Per-store access
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [       NP-1:0] wbuf_ready;
    wire    [    NP*NP-1:0] arb_grant;
    wire    [     NP*2-1:0] wbuf_level;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [       NP-1:0] wbuf_valid;
    wire    [NP*WBUF_W-1:0] wbuf_data;
    reg     [    NP*NP-1:0] store_req;
    wire    [ NP*ARB_W-1:0] arb_index;
    wire    [       NP-1:0] arb_valid;
    reg     [    NP*PW-1:0] arb_port;
    reg     [       NP-1:0] store_accept;
    reg     [    NP*PW-1:0] store_reader;
    reg     [       NP-1:0] store_take;
    reg     [       NP-1:0] write_soon;
    reg     [       NP-1:0] owner_next_req;
    reg     [       NP-1:0] ram_en;
    reg     [       NP-1:0] ram_we;
    // Slot and index are concatenated, so the top bits are unused when the store needs fewer
    /* verilator lint_off UNUSEDSIGNAL */
    reg     [NP*ADDR_W-1:0] ram_addr;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [    NP*64-1:0] ram_rdata;

    // Mark committed and builder-held slots
    always @(*) begin
        commit_mask  = {NM{1'b0}};
        hold_mask    = {NM{1'b0}};
        hold_in_mask = {NM{1'b0}};
        post_mask    = {NM{1'b0}};
        for (d = 0; d < ND; d = d + 1) begin
            if (commit_valid_reg[d] && ({1'b0, commit_port_reg[d*PW+:PW]} < NP_LIMIT)) begin
                commit_mask[{commit_port_reg[d*PW+:PW], commit_slot_reg[d*SLOT_W+:SLOT_W]}] = 1'b1;
            end
        end
        for (b = 0; b < NP; b = b + 1) begin
            if (hold_valid_reg[b] && ({1'b0, hold_port_reg[b*PW+:PW]} < NP_LIMIT)) begin
                hold_mask[{hold_port_reg[b*PW+:PW], hold_slot_reg[b*SLOT_W+:SLOT_W]}] = 1'b1;
            end
            if (hold_valid[b] && hold_set[b] && ({1'b0, hold_port[b*PW+:PW]} < NP_LIMIT)) begin
                hold_in_mask[{hold_port[b*PW+:PW], hold_slot[b*SLOT_W+:SLOT_W]}] = 1'b1;
            end
            if (post_valid[b] && ({1'b0, post_port[b*PW+:PW]} < NP_LIMIT)) begin
                post_mask[{post_port[b*PW+:PW], post_slot[b*SLOT_W+:SLOT_W]}] = 1'b1;
            end
        end
    end

    // A hold arriving this cycle also blocks the slot, so a late builder never shares it with a new frame.
    // A posted request holds its slot until the builder's own hold takes over in the cycle after the take.
    assign free_mask = ~(parse_reg | desc_reg | commit_mask | hold_mask | hold_in_mask | post_mask);

    // Update slot state
    always @(*) begin
        parse_next        = parse_reg;
        desc_next         = desc_reg;
        commit_valid_next = commit_valid_reg;
        commit_port_next  = commit_port_reg;
        commit_slot_next  = commit_slot_reg;
        hold_valid_next   = hold_valid_reg;
        hold_port_next    = hold_port_reg;
        hold_slot_next    = hold_slot_reg;
        alloc_ptr_next    = alloc_ptr_reg;
        alloc_grant_next  = {NP{1'b0}};
        alloc_slot_next   = alloc_slot_reg;

        // Pick in the request cycle from the round-robin pointer and answer in the next
        for (p = 0; p < NP; p = p + 1) begin
            found     = 1'b0;
            candidate = {SLOT_W{1'b0}};
            for (step = 0; step < SLOTS; step = step + 1) begin
                probe_wide = {1'b0, alloc_ptr_reg[p*SLOT_W+:SLOT_W]} + step[SLOT_W:0];
                if (probe_wide >= SLOT_LIMIT) begin
                    probe_wide = probe_wide - SLOT_LIMIT;
                end
                probe = probe_wide[SLOT_W-1:0];
                if (!found && free_mask[{p[PW-1:0], probe}]) begin
                    found     = 1'b1;
                    candidate = probe;
                end
            end
            if (alloc_req[p] && !port_rst_reg[p] && found) begin
                alloc_grant_next[p] = 1'b1;
                alloc_slot_next[p*SLOT_W+:SLOT_W] = candidate;
                alloc_ptr_next[p*SLOT_W+:SLOT_W]   = ({1'b0, candidate} == SLOT_LIMIT - 1'b1) ?
                                                     {SLOT_W{1'b0}} : candidate + 1'b1;
                parse_next[{p[PW-1:0], candidate}] = 1'b1;
            end
        end

        // End of frame
        for (p = 0; p < NP; p = p + 1) begin
            if (done_valid[p]) begin
                parse_next[{p[PW-1:0], done_slot[p*SLOT_W+:SLOT_W]}] = 1'b0;
                if (done_keep[p]) begin
                    desc_next[{p[PW-1:0], done_slot[p*SLOT_W+:SLOT_W]}] = 1'b1;
                end
            end
        end

        // Commit or release from the BMCA
        if (bm_valid && ({1'b0, bm_port} < NP_LIMIT)) begin
            if (bm_commit && desc_reg[{bm_port, bm_slot}]) begin
                commit_valid_next[bm_dom]               = 1'b1;
                commit_port_next[bm_dom*PW+:PW]         = bm_port;
                commit_slot_next[bm_dom*SLOT_W+:SLOT_W] = bm_slot;
            end
            if (!bm_commit && !desc_reg[{bm_port, bm_slot}] && commit_valid_reg[bm_dom] &&
                (commit_port_reg[bm_dom*PW +: PW] == bm_port) &&
                (commit_slot_reg[bm_dom*SLOT_W +: SLOT_W] == bm_slot)) begin
                commit_valid_next[bm_dom] = 1'b0;
            end
            desc_next[{bm_port, bm_slot}] = 1'b0;
        end

        // Builder holds
        for (b = 0; b < NP; b = b + 1) begin
            if (hold_valid[b]) begin
                hold_valid_next[b] = hold_set[b] && ({1'b0, hold_port[b*PW+:PW]} < NP_LIMIT);
                hold_port_next[b*PW+:PW] = hold_port[b*PW+:PW];
                hold_slot_next[b*SLOT_W+:SLOT_W] = hold_slot[b*SLOT_W+:SLOT_W];
            end
        end

        // Port reset frees every slot not held by a builder or a posted request
        for (p = 0; p < NP; p = p + 1) begin
            if (port_rst_reg[p]) begin
                parse_next[p*SPAN+:SPAN] = {SPAN{1'b0}};
                desc_next[p*SPAN+:SPAN]  = {SPAN{1'b0}};
                hold_valid_next[p]       = 1'b0;
                for (d = 0; d < ND; d = d + 1) begin
                    if (commit_port_next[d*PW+:PW] == p[PW-1:0]) begin
                        commit_valid_next[d] = 1'b0;
                    end
                end
            end
        end
    end

    // Arbitrate builders per store
    always @(*) begin
        store_req = {NP * NP{1'b0}};
        for (b = 0; b < NP; b = b + 1) begin
            for (q = 0; q < NP; q = q + 1) begin
                store_req[q*NP+b] = rd_valid[b] && !port_rst_reg[b] && (rd_port[b*PW+:PW] == q[PW-1:0]);
            end
        end
    end

    generate
        for (g = 0; g < NP; g = g + 1) begin : g_store
            atw_rr_arb #(
                .N(NP)
            ) u_arb (
                .clk        (clk),
                .rst_n      (rst_n),
                .req        (store_req[g*NP+:NP]),
                .advance    (offer_new_next[g]),
                .grant      (arb_grant[g*NP+:NP]),
                .grant_index(arb_index[g*ARB_W+:ARB_W]),
                .grant_valid(arb_valid[g])
            );

            // Buffer parser writes
            atw_fifo #(
                .WIDTH(WBUF_W),
                .DEPTH(2)
            ) u_wbuf (
                .clk(clk),
                .rst_n(rst_n),
                .clear(port_rst_reg[g]),
                .s_valid(wr_valid[g] && !port_rst_reg[g]),
                .s_ready(wbuf_ready[g]),
                .s_data({
                    wr_slot[g*SLOT_W+:SLOT_W],
                    wr_index[g*INDEX_W+:INDEX_W],
                    wr_data[g*ENTRY_W+:ENTRY_W]
                }),
                .m_valid(wbuf_valid[g]),
                .m_ready(1'b1),
                .m_data(wbuf_data[g*WBUF_W+:WBUF_W]),
                .level(wbuf_level[g*2+:2])
            );

            atw_ram_1p #(
                .WIDTH(ENTRY_W),
                .DEPTH(RAM_DEPTH)
            ) u_ram (
                .clk  (clk),
                .en   (ram_en[g]),
                .we   (ram_we[g]),
                .addr (ram_addr[g*ADDR_W+:RAM_ADDR_W]),
                .wdata(wbuf_data[g*WBUF_W+:ENTRY_W]),
                .rdata(ram_rdata[g*ENTRY_W+:ENTRY_W])
            );
        end
    endgenerate

    // Widen arbiter indices
    always @(*) begin
        arb_port = {NP * PW{1'b0}};
        for (q = 0; q < NP; q = q + 1) begin
            arb_port[q*PW+:PW] = {{(PW - ARB_W) {1'b0}}, arb_index[q*ARB_W+:ARB_W]};
        end
    end

    // Accept the read of the builder offered the store, unless the builder has moved on
    always @(*) begin
        store_accept = {NP{1'b0}};
        store_take   = {NP{1'b0}};
        store_reader = offer_reader_reg;
        ram_en       = {NP{1'b0}};
        ram_we       = {NP{1'b0}};
        ram_addr     = {NP * ADDR_W{1'b0}};
        for (q = 0; q < NP; q = q + 1) begin
            for (b = 0; b < NP; b = b + 1) begin
                if (offer_valid_reg[q] && (offer_reader_reg[q*PW+:PW] == b[PW-1:0])) begin
                    ram_addr[q*ADDR_W+:ADDR_W] = {
                        rd_slot[b*SLOT_W+:SLOT_W], rd_index[b*INDEX_W+:INDEX_W]
                    };
                    if (store_req[q*NP+b]) begin
                        store_accept[q] = 1'b1;
                        store_take[q]   = offer_new_reg[q];
                    end
                end
            end
            // Read for the offered builder even if it has moved on, so rd_port stays off the macro pins
            if (wbuf_valid[q]) begin
                ram_en[q]                  = 1'b1;
                ram_we[q]                  = 1'b1;
                ram_addr[q*ADDR_W+:ADDR_W] = wbuf_data[q*WBUF_W+ENTRY_W+:ADDR_W];
            end else if (offer_valid_reg[q]) begin
                ram_en[q] = 1'b1;
            end
        end
    end

    // Release ownership on a new hold, a release or a builder reset
    always @(*) begin
        owner_valid_next = owner_valid_reg;
        owner_next       = owner_reg;
        for (q = 0; q < NP; q = q + 1) begin
            for (b = 0; b < NP; b = b + 1) begin
                if ((hold_valid[b] || port_rst_reg[b]) && (owner_reg[q*PW+:PW] == b[PW-1:0])) begin
                    owner_valid_next[q] = 1'b0;
                end
            end
            if (store_take[q]) begin
                owner_valid_next[q]  = 1'b1;
                owner_next[q*PW+:PW] = offer_reader_reg[q*PW+:PW];
            end
        end
    end

    // Offer each store for the next cycle to its owner, or to a new owner from the arbiter.
    // A buffered write takes the RAM in the next cycle when the buffer is full or takes a word now.
    always @(*) begin
        offer_valid_next  = {NP{1'b0}};
        offer_new_next    = {NP{1'b0}};
        offer_reader_next = offer_reader_reg;
        owner_next_req    = {NP{1'b0}};
        for (q = 0; q < NP; q = q + 1) begin
            write_soon[q] = (wbuf_level[q*2+:2] == 2'd2) || (wr_valid[q] && !port_rst_reg[q]);
            for (b = 0; b < NP; b = b + 1) begin
                if (owner_next[q*PW+:PW] == b[PW-1:0]) begin
                    owner_next_req[q] = store_req[q*NP+b];
                end
            end
            if (!write_soon[q]) begin
                if (owner_valid_next[q]) begin
                    offer_valid_next[q]         = owner_next_req[q];
                    offer_reader_next[q*PW+:PW] = owner_next[q*PW+:PW];
                end else begin
                    offer_valid_next[q]         = arb_valid[q];
                    offer_new_next[q]           = arb_valid[q];
                    offer_reader_next[q*PW+:PW] = arb_port[q*PW+:PW];
                end
            end
        end
    end

    // Tell each builder from a register whether a store is offered to it in the next cycle
    always @(*) begin
        rd_ready_next = {NP{1'b0}};
        for (q = 0; q < NP; q = q + 1) begin
            for (b = 0; b < NP; b = b + 1) begin
                if (offer_valid_next[q] && (offer_reader_next[q*PW+:PW] == b[PW-1:0])) begin
                    rd_ready_next[b] = 1'b1;
                end
            end
        end
    end

    // Steer read data to the builders
    always @(*) begin
        rsp_valid_next = {NP{1'b0}};
        rsp_data_next  = rsp_data;
        for (b = 0; b < NP; b = b + 1) begin
            for (q = 0; q < NP; q = q + 1) begin
                if (read_reg[q] && (reader_reg[q*PW+:PW] == b[PW-1:0]) && !port_rst_reg[b]) begin
                    rsp_valid_next[b]                 = 1'b1;
                    rsp_data_next[b*ENTRY_W+:ENTRY_W] = ram_rdata[q*ENTRY_W+:ENTRY_W];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            parse_reg        <= {NM{1'b0}};
            desc_reg         <= {NM{1'b0}};
            commit_valid_reg <= {ND{1'b0}};
            commit_port_reg  <= {ND * PW{1'b0}};
            commit_slot_reg  <= {ND * SLOT_W{1'b0}};
            hold_valid_reg   <= {NP{1'b0}};
            hold_port_reg    <= {NP * PW{1'b0}};
            hold_slot_reg    <= {NP * SLOT_W{1'b0}};
            alloc_ptr_reg    <= {NP * SLOT_W{1'b0}};
            alloc_grant_reg  <= {NP{1'b0}};
            alloc_slot_reg   <= {NP * SLOT_W{1'b0}};
            offer_valid_reg  <= {NP{1'b0}};
            offer_new_reg    <= {NP{1'b0}};
            offer_reader_reg <= {NP * PW{1'b0}};
            rd_ready_reg     <= {NP{1'b0}};
            owner_valid_reg  <= {NP{1'b0}};
            owner_reg        <= {NP * PW{1'b0}};
            read_reg         <= {NP{1'b0}};
            reader_reg       <= {NP * PW{1'b0}};
            rsp_valid        <= {NP{1'b0}};
            rsp_data         <= {NP * 64{1'b0}};
        end else begin
            parse_reg        <= parse_next;
            desc_reg         <= desc_next;
            commit_valid_reg <= commit_valid_next;
            commit_port_reg  <= commit_port_next;
            commit_slot_reg  <= commit_slot_next;
            hold_valid_reg   <= hold_valid_next;
            hold_port_reg    <= hold_port_next;
            hold_slot_reg    <= hold_slot_next;
            alloc_ptr_reg    <= alloc_ptr_next;
            alloc_grant_reg  <= alloc_grant_next;
            alloc_slot_reg   <= alloc_slot_next;
            offer_valid_reg  <= offer_valid_next;
            offer_new_reg    <= offer_new_next;
            offer_reader_reg <= offer_reader_next;
            rd_ready_reg     <= rd_ready_next;
            owner_valid_reg  <= owner_valid_next;
            owner_reg        <= owner_next;
            read_reg         <= store_accept;
            reader_reg       <= store_reader;
            rsp_valid        <= rsp_valid_next;
            rsp_data         <= rsp_data_next;
        end
    end

    assign rd_ready    = rd_ready_reg;
    assign alloc_grant = alloc_grant_reg;
    assign alloc_slot  = alloc_slot_reg;

endmodule
