// Atwater-PTP engine front end

`include "atw_defs.vh"

module atw_eng_front #(
    parameter NUM_PORTS    = 4,
    parameter NUM_WORK     = 1,
    parameter DESC_W       = `ATW_DS_W,
    parameter DESC_WORDS   = `ATW_DS_WORDS,
    parameter REC_W        = `ATW_REC_W,
    parameter NUM_CLASSES  = NUM_WORK + 2,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [NUM_PORTS-1:0] port_rst,

    input  wire [                 NUM_PORTS-1:0] s_desc_valid,
    output wire [                 NUM_PORTS-1:0] s_desc_req,
    input  wire [                 NUM_PORTS-1:0] s_desc_grant,
    input  wire [                 NUM_PORTS-1:0] s_desc_word_valid,
    input  wire [NUM_PORTS*`ATW_DESC_WORD_W-1:0] s_desc_word_data,
    input  wire [                 NUM_PORTS-1:0] s_desc_word_last,
    input  wire [                 NUM_PORTS-1:0] s_desc_word_drop,
    input  wire [                 NUM_PORTS-1:0] s_rec_valid,
    input  wire [           NUM_PORTS*REC_W-1:0] s_rec_data,
    output wire [                 NUM_PORTS-1:0] s_rec_ready,
    input  wire [                  NUM_WORK-1:0] work_req,

    output wire                    m_item_valid,
    input  wire                    m_item_ready,
    output wire [ NUM_CLASSES-1:0] m_item_kind,
    output wire [PORT_INDEX_W-1:0] m_item_port,
    output wire [      DESC_W-1:0] m_item_desc,
    output wire [       REC_W-1:0] m_item_rec,
    output wire                    m_item_stale
);

    localparam NP = NUM_PORTS;
    localparam NC = NUM_CLASSES;
    localparam CLASS_W = (NC > 1) ? $clog2(NC) : 1;
    localparam DATA_W = (DESC_W > REC_W) ? DESC_W : REC_W;
    localparam WW = `ATW_DESC_WORD_W;
    localparam WORD_W = (DESC_WORDS > 1) ? $clog2(DESC_WORDS) : 1;
    localparam CLASS_REC = 0;
    localparam CLASS_DESC = 1;

    reg                     item_valid_reg;
    reg                     item_valid_next;
    reg  [          NC-1:0] item_kind_reg;
    reg  [          NC-1:0] item_kind_next;
    reg  [PORT_INDEX_W-1:0] item_port_reg;
    reg  [PORT_INDEX_W-1:0] item_port_next;
    reg  [      DATA_W-1:0] item_data_reg;
    reg  [      DATA_W-1:0] item_data_next;
    reg                     item_stale_reg;
    reg                     item_stale_next;

    // Descriptor fetch
    reg                     fetch_reg;
    reg                     fetch_next;
    reg                     granted_reg;
    reg                     granted_next;
    reg  [PORT_INDEX_W-1:0] fetch_port_reg;
    reg  [PORT_INDEX_W-1:0] fetch_port_next;
    reg  [      WORD_W-1:0] fetch_word_reg;
    reg  [      WORD_W-1:0] fetch_word_next;
    wire                    word_valid;
    wire                    word_last;
    wire                    word_drop;
    wire [          WW-1:0] word_data;
    wire                    fetch_cancel;

    wire                    load;
    wire                    take;
    wire [          NC-1:0] class_req;
    wire [          NC-1:0] class_grant;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [     CLASS_W-1:0] class_index;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                    class_valid;
    wire [PORT_INDEX_W-1:0] rec_index;
    wire                    rec_any;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [          NP-1:0] desc_grant;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PORT_INDEX_W-1:0] desc_index;
    wire                    desc_any;
    wire [    NUM_WORK-1:0] held_work;
    wire [      DATA_W-1:0] rec_word;

    // Record landing buffer
    reg  [          NP-1:0] rec_sel_reg;
    reg  [          NP-1:0] rec_sel_next;
    reg  [PORT_INDEX_W-1:0] rec_sel_port_reg;
    reg  [PORT_INDEX_W-1:0] rec_sel_port_next;
    reg  [             1:0] land_count_reg;
    reg  [             1:0] land_count_next;
    reg  [PORT_INDEX_W-1:0] land_head_port_reg;
    reg  [PORT_INDEX_W-1:0] land_head_port_next;
    reg  [       REC_W-1:0] land_head_data_reg;
    reg  [       REC_W-1:0] land_head_data_next;
    reg  [PORT_INDEX_W-1:0] land_tail_port_reg;
    reg  [PORT_INDEX_W-1:0] land_tail_port_next;
    reg  [       REC_W-1:0] land_tail_data_reg;
    reg  [       REC_W-1:0] land_tail_data_next;
    reg                     land_head_stale_reg;
    reg                     land_head_stale_next;
    reg                     land_tail_stale_reg;
    reg                     land_tail_stale_next;
    wire                    rec_in;
    wire [       REC_W-1:0] rec_in_data;
    wire                    rec_deq;
    wire                    rec_stale;
    wire                    land_room;
    wire [          NP-1:0] offer_grant;
    wire [PORT_INDEX_W-1:0] offer_index;
    wire                    offer_any;

    // Skip a work source while its item is in the register, also in the cycle it is taken,
    // because the request of that source reflects its state before the work is done.
    assign held_work = item_valid_reg ? item_kind_reg[NC-1:2] : {NUM_WORK{1'b0}};
    assign class_req = {work_req & ~held_work, desc_any, rec_any};

    // Refill the register whenever it is empty or being taken, and not during a fetch
    assign load      = !item_valid_reg || m_item_ready;
    assign take      = load && class_valid && !fetch_reg;

    // Pick a class
    atw_rr_arb #(
        .N      (NC),
        .INDEX_W(CLASS_W)
    ) u_class_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (class_req),
        .advance    (take),
        .grant      (class_grant),
        .grant_index(class_index),
        .grant_valid(class_valid)
    );

    // Pick a port per class
    // Offer the next pop to one port from a register, skipping the port popped now
    atw_rr_arb #(
        .N      (NP),
        .INDEX_W(PORT_INDEX_W)
    ) u_rec_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (s_rec_valid & ~rec_sel_reg),
        .advance    (land_room),
        .grant      (offer_grant),
        .grant_index(offer_index),
        .grant_valid(offer_any)
    );

    atw_rr_arb #(
        .N      (NP),
        .INDEX_W(PORT_INDEX_W)
    ) u_desc_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (s_desc_valid),
        .advance    (take && class_grant[CLASS_DESC]),
        .grant      (desc_grant),
        .grant_index(desc_index),
        .grant_valid(desc_any)
    );

    // Pop the offered port, whose record lands in the buffer or passes to the item register
    assign s_rec_ready = rec_sel_reg;
    assign rec_in = |(s_rec_valid & rec_sel_reg);
    assign rec_in_data = s_rec_data[rec_sel_port_reg*REC_W+:REC_W];
    assign rec_any = (land_count_reg != 2'd0) || rec_in;
    assign rec_index = (land_count_reg != 2'd0) ? land_head_port_reg : rec_sel_port_reg;
    assign rec_word = {
        {(DATA_W - REC_W) {1'b0}}, (land_count_reg != 2'd0) ? land_head_data_reg : rec_in_data
    };
    assign rec_deq = take && class_grant[CLASS_REC];
    assign rec_stale = port_rst[rec_index] || ((land_count_reg != 2'd0) && land_head_stale_reg);

    // Offer a pop only when the buffer keeps room for it whatever the engine takes
    assign land_room = (land_count_next != 2'd2) && offer_any;

    always @(*) begin
        land_count_next      = land_count_reg + {1'b0, rec_in} - {1'b0, rec_deq};
        land_head_port_next  = land_head_port_reg;
        land_tail_port_next  = land_tail_port_reg;
        land_head_data_next  = land_head_data_reg;
        land_tail_data_next  = land_tail_data_reg;

        // Keep every port reset of a waiting record, because the wait
        // outlasts sixteen reset pulses and the port epoch would match again
        land_head_stale_next = land_head_stale_reg || port_rst[land_head_port_reg];
        land_tail_stale_next = land_tail_stale_reg || port_rst[land_tail_port_reg];

        // Shift out the head taken by the engine
        if (rec_deq && (land_count_reg != 2'd0)) begin
            land_head_port_next  = land_tail_port_reg;
            land_head_data_next  = land_tail_data_reg;
            land_head_stale_next = land_tail_stale_next;
        end

        // Keep a popped record the engine did not take in this cycle
        if (rec_in && !(rec_deq && (land_count_reg == 2'd0))) begin
            if (land_count_reg - {1'b0, rec_deq} == 2'd0) begin
                land_head_port_next  = rec_sel_port_reg;
                land_head_data_next  = rec_in_data;
                land_head_stale_next = port_rst[rec_sel_port_reg];
            end else begin
                land_tail_port_next  = rec_sel_port_reg;
                land_tail_data_next  = rec_in_data;
                land_tail_stale_next = port_rst[rec_sel_port_reg];
            end
        end

        rec_sel_next      = land_room ? offer_grant : {NP{1'b0}};
        rec_sel_port_next = land_room ? offer_index : rec_sel_port_reg;
    end

    // Ask the fetched port for its head descriptor until granted
    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_req
            assign s_desc_req[g] = fetch_reg && !granted_reg && (fetch_port_reg == g);
        end
    endgenerate

    // A port reset can empty the class before the grant
    assign fetch_cancel = fetch_reg && !granted_reg && !s_desc_valid[fetch_port_reg];
    assign word_valid   = fetch_reg && granted_reg && s_desc_word_valid[fetch_port_reg];
    assign word_last    = s_desc_word_last[fetch_port_reg];
    assign word_drop    = s_desc_word_drop[fetch_port_reg];
    assign word_data    = s_desc_word_data[fetch_port_reg*WW+:WW];

    // Load the taken item, a descriptor only once its last word is in
    always @(*) begin
        item_valid_next = item_valid_reg;
        item_kind_next  = item_kind_reg;
        item_port_next  = item_port_reg;
        item_data_next  = item_data_reg;
        item_stale_next = item_stale_reg;
        fetch_next      = fetch_reg;
        granted_next    = granted_reg;
        fetch_port_next = fetch_port_reg;
        fetch_word_next = fetch_word_reg;

        if (load && !fetch_reg) begin
            item_valid_next = class_valid && !class_grant[CLASS_DESC];
            item_kind_next  = class_grant;
        end

        if (take && class_grant[CLASS_REC]) begin
            item_port_next  = rec_index;
            item_data_next  = rec_word;
            item_stale_next = rec_stale;
        end else if (take && class_grant[CLASS_DESC]) begin
            fetch_next      = 1'b1;
            granted_next    = 1'b0;
            fetch_port_next = desc_index;
            fetch_word_next = {WORD_W{1'b0}};
        end

        if (fetch_cancel) begin
            fetch_next = 1'b0;
        end

        if (fetch_reg && s_desc_grant[fetch_port_reg]) begin
            granted_next = 1'b1;
        end

        // Words arrive on consecutive cycles after the grant
        if (word_valid) begin
            item_data_next[fetch_word_reg*WW+:WW] = word_data;
            fetch_word_next                       = fetch_word_reg + 1'b1;
            if (word_last) begin
                fetch_next      = 1'b0;
                item_valid_next = !word_drop;
                item_port_next  = fetch_port_reg;
                item_stale_next = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            item_valid_reg      <= 1'b0;
            item_kind_reg       <= {NC{1'b0}};
            item_port_reg       <= {PORT_INDEX_W{1'b0}};
            fetch_reg           <= 1'b0;
            granted_reg         <= 1'b0;
            fetch_port_reg      <= {PORT_INDEX_W{1'b0}};
            fetch_word_reg      <= {WORD_W{1'b0}};
            rec_sel_reg         <= {NP{1'b0}};
            rec_sel_port_reg    <= {PORT_INDEX_W{1'b0}};
            land_count_reg      <= 2'd0;
            item_stale_reg      <= 1'b0;
            land_head_stale_reg <= 1'b0;
            land_tail_stale_reg <= 1'b0;
        end else begin
            item_valid_reg      <= item_valid_next;
            item_kind_reg       <= item_kind_next;
            item_port_reg       <= item_port_next;
            fetch_reg           <= fetch_next;
            granted_reg         <= granted_next;
            fetch_port_reg      <= fetch_port_next;
            fetch_word_reg      <= fetch_word_next;
            rec_sel_reg         <= rec_sel_next;
            rec_sel_port_reg    <= rec_sel_port_next;
            land_count_reg      <= land_count_next;
            item_stale_reg      <= item_stale_next;
            land_head_stale_reg <= land_head_stale_next;
            land_tail_stale_reg <= land_tail_stale_next;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        item_data_reg      <= item_data_next;
        land_head_port_reg <= land_head_port_next;
        land_tail_port_reg <= land_tail_port_next;
        land_head_data_reg <= land_head_data_next;
        land_tail_data_reg <= land_tail_data_next;
    end

    assign m_item_valid = item_valid_reg;
    assign m_item_kind  = item_kind_reg;
    assign m_item_port  = item_port_reg;
    assign m_item_desc  = item_data_reg[DESC_W-1:0];
    assign m_item_rec   = item_data_reg[REC_W-1:0];
    assign m_item_stale = item_stale_reg;

endmodule
