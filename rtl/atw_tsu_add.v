// Shared timestamp adder

`include "atw_defs.vh"

module atw_tsu_add #(
    parameter NUM_REQ = 5,
    parameter ADJ_W   = 40
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [          NUM_REQ-1:0] req_valid,
    input  wire [NUM_REQ*`ATW_TS_W-1:0] req_ts,
    input  wire [    NUM_REQ*ADJ_W-1:0] req_adjust,
    output reg  [          NUM_REQ-1:0] req_grant,
    output wire [          NUM_REQ-1:0] out_valid,
    output wire [        `ATW_TS_W-1:0] out_ts
);

    localparam SW = `ATW_TS_W;
    localparam SUM_W = 48;
    // One second in units of 2^-16 ns
    localparam [SUM_W-1:0] SUB_PER_SEC = 48'd65536000000000;

    reg                          found;
    reg         [        SW-1:0] in_ts;
    reg signed  [     ADJ_W-1:0] in_adjust;
    reg         [   NUM_REQ-1:0] sum_valid_reg;
    reg         [   NUM_REQ-1:0] out_valid_reg;
    reg signed  [     SUM_W-1:0] sum_reg;
    reg         [`ATW_SEC_W-1:0] sec_reg;
    reg         [          45:0] part_reg;
    reg         [`ATW_SEC_W-1:0] sec_out_reg;
    integer                      r;

    wire signed [     SUM_W-1:0] ns_frac = {2'b00, in_ts[`ATW_TS_NS], in_ts[`ATW_TS_FRAC]};
    wire signed [     SUM_W-1:0] adjust_ext = {{(SUM_W - ADJ_W) {in_adjust[ADJ_W-1]}}, in_adjust};
    wire        [          45:0] sum_up = sum_reg[45:0] + SUB_PER_SEC[45:0];
    wire        [     SUM_W-1:0] sum_down = sum_reg - SUB_PER_SEC;
    wire                         borrow = sum_reg[SUM_W-1];
    wire                         carry = !borrow && !sum_down[SUM_W-1];

    // Grant the lowest requester index, so egress requests go first
    always @(*) begin
        found     = 1'b0;
        req_grant = {NUM_REQ{1'b0}};
        in_ts     = req_ts[0+:SW];
        in_adjust = req_adjust[0+:ADJ_W];
        for (r = 0; r < NUM_REQ; r = r + 1) begin
            if (req_valid[r] && !found) begin
                found     = 1'b1;
                req_grant = {{(NUM_REQ - 1) {1'b0}}, 1'b1} << r;
                in_ts     = req_ts[r*SW+:SW];
                in_adjust = req_adjust[r*ADJ_W+:ADJ_W];
            end
        end
    end

    // Tag each sum with its requester
    always @(posedge clk) begin
        if (!rst_n) begin
            sum_valid_reg <= {NUM_REQ{1'b0}};
            out_valid_reg <= {NUM_REQ{1'b0}};
        end else begin
            sum_valid_reg <= req_grant;
            out_valid_reg <= sum_valid_reg;
        end
    end

    // Add the interval below the seconds
    always @(posedge clk) begin
        sum_reg <= ns_frac + adjust_ext;
        sec_reg <= in_ts[`ATW_TS_SEC];
    end

    // Wrap into one second and move the seconds
    always @(posedge clk) begin
        if (borrow) begin
            part_reg    <= sum_up;
            sec_out_reg <= sec_reg - 1'b1;
        end else if (carry) begin
            part_reg    <= sum_down[45:0];
            sec_out_reg <= sec_reg + 1'b1;
        end else begin
            part_reg    <= sum_reg[45:0];
            sec_out_reg <= sec_reg;
        end
    end

    assign out_valid = out_valid_reg;
    assign out_ts    = {sec_out_reg, part_reg[45:16], part_reg[15:0]};

endmodule
