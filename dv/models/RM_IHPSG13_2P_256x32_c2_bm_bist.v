// Simulation model of the 256x32 two-port SRAM macro

// Delay select, test and clock of port B are not modelled
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  wire          A_CLK,
    input  wire          A_MEN,
    input  wire          A_WEN,
    input  wire          A_REN,
    input  wire [7:0]  A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire          A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire          A_BIST_CLK,
    input  wire          A_BIST_EN,
    input  wire          A_BIST_MEN,
    input  wire          A_BIST_WEN,
    input  wire          A_BIST_REN,
    input  wire [7:0]  A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire          B_CLK,
    input  wire          B_MEN,
    input  wire          B_WEN,
    input  wire          B_REN,
    input  wire [7:0]  B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire          B_DLY,
    output wire [31:0] B_DOUT,
    input  wire [31:0] B_BM,
    input  wire          B_BIST_CLK,
    input  wire          B_BIST_EN,
    input  wire          B_BIST_MEN,
    input  wire          B_BIST_WEN,
    input  wire          B_BIST_REN,
    input  wire [7:0]  B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

    reg [31:0] memory [0:255];
    reg [31:0] written [0:255];
    integer row;
    reg [31:0] dout_a_reg;
    reg [31:0] dout_b_reg;

    wire [31:0] mask_a = A_BM;
    wire [31:0] mask_b = B_BM;
    wire write_a = A_MEN && A_WEN;
    wire write_b = B_MEN && B_WEN;
    wire read_a = A_MEN && A_REN && !A_WEN;
    wire read_b = B_MEN && B_REN && !B_WEN;

    // Start with no bit written, so a read of one returns X
    initial begin
        for (row = 0; row < 256; row = row + 1) begin
            written[row] = {32{1'b0}};
        end
    end

    function [31:0] stored;
        input [31:0] data;
        input [31:0] known;
        begin
            stored = (data & known) | ({32{1'bx}} & ~known);
        end
    endfunction

    // Write both ports
    always @(posedge A_CLK) begin
        if (write_a) begin
            memory[A_ADDR]  <= (memory[A_ADDR] & ~mask_a) | (A_DIN & mask_a);
            written[A_ADDR] <= written[A_ADDR] | mask_a;
        end
        if (write_b) begin
            memory[B_ADDR]  <= (memory[B_ADDR] & ~mask_b) | (B_DIN & mask_b);
            written[B_ADDR] <= written[B_ADDR] | mask_b;
        end
    end

    // Return X on a read of a row the other port writes in the same cycle
    always @(posedge A_CLK) begin
        if (read_a) begin
            dout_a_reg <= (write_b && B_ADDR == A_ADDR) ? {32{1'bx}} : stored(memory[A_ADDR], written[A_ADDR]);
        end
        if (read_b) begin
            dout_b_reg <= (write_a && A_ADDR == B_ADDR) ? {32{1'bx}} : stored(memory[B_ADDR], written[B_ADDR]);
        end
    end

    assign A_DOUT = dout_a_reg;
    assign B_DOUT = dout_b_reg;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
