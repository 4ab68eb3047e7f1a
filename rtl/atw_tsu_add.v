// Timestamp plus signed interval

`include "atw_defs.vh"

module atw_tsu_add #(
    parameter ADJ_W = 40
) (
    input  wire                        clk,
    input  wire        [`ATW_TS_W-1:0] in_ts,
    input  wire signed [    ADJ_W-1:0] in_adjust,
    output wire        [`ATW_TS_W-1:0] out_ts
);

    localparam SUM_W = 48;
    // One second in units of 2^-16 ns
    localparam [SUM_W-1:0] SUB_PER_SEC = 48'd65536000000000;

    reg signed  [     SUM_W-1:0] sum_reg;
    reg         [`ATW_SEC_W-1:0] sec_reg;
    reg         [          45:0] part_reg;
    reg         [`ATW_SEC_W-1:0] sec_out_reg;

    wire signed [     SUM_W-1:0] ns_frac = {2'b00, in_ts[`ATW_TS_NS], in_ts[`ATW_TS_FRAC]};
    wire signed [     SUM_W-1:0] adjust_ext = {{(SUM_W - ADJ_W) {in_adjust[ADJ_W-1]}}, in_adjust};
    wire        [          45:0] sum_up = sum_reg[45:0] + SUB_PER_SEC[45:0];
    wire        [     SUM_W-1:0] sum_down = sum_reg - SUB_PER_SEC;
    wire                         borrow = sum_reg[SUM_W-1];
    wire                         carry = !borrow && !sum_down[SUM_W-1];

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

    assign out_ts = {sec_out_reg, part_reg[45:16], part_reg[15:0]};

endmodule
