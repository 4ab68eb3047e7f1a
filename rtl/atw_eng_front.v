// Atwater-PTP engine front end

`include "atw_defs.vh"

module atw_eng_front #(
    parameter NUM_PORTS    = 4,
    parameter NUM_WORK     = 1,
    parameter DESC_W       = `ATW_DESC_W,
    parameter REC_W        = `ATW_REC_W,
    parameter NUM_CLASSES  = NUM_WORK + 2,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input wire clk,
    input wire rst_n,

    input  wire [       NUM_PORTS-1:0] s_desc_valid,
    input  wire [NUM_PORTS*DESC_W-1:0] s_desc_data,
    output wire [       NUM_PORTS-1:0] s_desc_ready,
    input  wire [       NUM_PORTS-1:0] s_rec_valid,
    input  wire [ NUM_PORTS*REC_W-1:0] s_rec_data,
    output wire [       NUM_PORTS-1:0] s_rec_ready,
    input  wire [        NUM_WORK-1:0] work_req,

    output wire                    m_item_valid,
    input  wire                    m_item_ready,
    output wire [ NUM_CLASSES-1:0] m_item_kind,
    output wire [PORT_INDEX_W-1:0] m_item_port,
    output wire [      DESC_W-1:0] m_item_desc,
    output wire [       REC_W-1:0] m_item_rec
);

    localparam NP = NUM_PORTS;
    localparam NC = NUM_CLASSES;
    localparam CLASS_W = (NC > 1) ? $clog2(NC) : 1;
    localparam DATA_W = (DESC_W > REC_W) ? DESC_W : REC_W;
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

    wire                    load;
    wire                    take;
    wire [          NC-1:0] class_req;
    wire [          NC-1:0] class_grant;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [     CLASS_W-1:0] class_index;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                    class_valid;
    wire [          NP-1:0] rec_grant;
    wire [PORT_INDEX_W-1:0] rec_index;
    wire                    rec_any;
    wire [          NP-1:0] desc_grant;
    wire [PORT_INDEX_W-1:0] desc_index;
    wire                    desc_any;
    wire [    NUM_WORK-1:0] held_work;
    wire [      DATA_W-1:0] rec_word;
    wire [      DATA_W-1:0] desc_word;

    // Skip a work source while its item is in the register, also in the cycle it is taken,
    // because the request of that source reflects its state before the work is done.
    assign held_work = item_valid_reg ? item_kind_reg[NC-1:2] : {NUM_WORK{1'b0}};
    assign class_req = {work_req & ~held_work, desc_any, rec_any};

    // Refill the register whenever it is empty or being taken
    assign load      = !item_valid_reg || m_item_ready;
    assign take      = load && class_valid;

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
    atw_rr_arb #(
        .N      (NP),
        .INDEX_W(PORT_INDEX_W)
    ) u_rec_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (s_rec_valid),
        .advance    (take && class_grant[CLASS_REC]),
        .grant      (rec_grant),
        .grant_index(rec_index),
        .grant_valid(rec_any)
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

    assign rec_word     = {{(DATA_W - REC_W) {1'b0}}, s_rec_data[rec_index*REC_W+:REC_W]};
    assign desc_word    = {{(DATA_W - DESC_W) {1'b0}}, s_desc_data[desc_index*DESC_W+:DESC_W]};

    // Pop the granted port
    assign s_rec_ready  = (take && class_grant[CLASS_REC]) ? rec_grant : {NP{1'b0}};
    assign s_desc_ready = (take && class_grant[CLASS_DESC]) ? desc_grant : {NP{1'b0}};

    // Load the taken item
    always @(*) begin
        item_valid_next = item_valid_reg;
        item_kind_next  = item_kind_reg;
        item_port_next  = item_port_reg;
        item_data_next  = item_data_reg;

        if (load) begin
            item_valid_next = class_valid;
            item_kind_next  = class_grant;
        end

        if (take && class_grant[CLASS_REC]) begin
            item_port_next = rec_index;
            item_data_next = rec_word;
        end else if (take && class_grant[CLASS_DESC]) begin
            item_port_next = desc_index;
            item_data_next = desc_word;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            item_valid_reg <= 1'b0;
            item_kind_reg  <= {NC{1'b0}};
            item_port_reg  <= {PORT_INDEX_W{1'b0}};
        end else begin
            item_valid_reg <= item_valid_next;
            item_kind_reg  <= item_kind_next;
            item_port_reg  <= item_port_next;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        item_data_reg <= item_data_next;
    end

    assign m_item_valid = item_valid_reg;
    assign m_item_kind  = item_kind_reg;
    assign m_item_port  = item_port_reg;
    assign m_item_desc  = item_data_reg[DESC_W-1:0];
    assign m_item_rec   = item_data_reg[REC_W-1:0];

endmodule
