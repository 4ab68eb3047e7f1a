// Simulation model of the 512x64 single-port SRAM macro

// Delay select, test and clock of port B are not modelled
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  wire          A_CLK,
    input  wire          A_MEN,
    input  wire          A_WEN,
    input  wire          A_REN,
    input  wire [8:0]  A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire          A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire          A_BIST_CLK,
    input  wire          A_BIST_EN,
    input  wire          A_BIST_MEN,
    input  wire          A_BIST_WEN,
    input  wire          A_BIST_REN,
    input  wire [8:0]  A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

    reg [63:0] memory [0:511];
    reg [63:0] written [0:511];
    integer row;
    reg [63:0] dout_reg;

    // Start with no bit written, so a read of one returns X
    initial begin
        for (row = 0; row < 512; row = row + 1) begin
            written[row] = {64{1'b0}};
        end
    end

    function [63:0] stored;
        input [63:0] data;
        input [63:0] known;
        begin
            stored = (data & known) | ({64{1'bx}} & ~known);
        end
    endfunction

    // Write through on a write with read enable, as the macro does
    always @(posedge A_CLK) begin
        if (A_MEN && A_WEN) begin
            memory[A_ADDR]  <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
            written[A_ADDR] <= written[A_ADDR] | A_BM;
            if (A_REN) begin
                dout_reg <= stored((memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM), written[A_ADDR] | A_BM);
            end
        end else if (A_MEN && A_REN) begin
            dout_reg <= stored(memory[A_ADDR], written[A_ADDR]);
        end
    end

    assign A_DOUT = dout_reg;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
