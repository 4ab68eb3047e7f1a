// One-row model of the 256x32 two-port SRAM macro

// Only the row named by watch_row is stored. The harness holds watch_row
// constant, and a read of any other row, or of the watched row while port A
// writes it, returns a free value. The bit masks and the test ports are not
// modelled, because the RAM wrapper writes whole words on port A only.
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire [31:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [31:0] A_BIST_DIN,
    input  wire [31:0] A_BIST_BM,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 7:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT,
    input  wire [31:0] B_BM,
    input  wire        B_BIST_CLK,
    input  wire        B_BIST_EN,
    input  wire        B_BIST_MEN,
    input  wire        B_BIST_WEN,
    input  wire        B_BIST_REN,
    input  wire [ 7:0] B_BIST_ADDR,
    input  wire [31:0] B_BIST_DIN,
    input  wire [31:0] B_BIST_BM
);

    // Left undriven, so free
    wire [ 7:0] watch_row;
    wire [31:0] other_data;

    reg  [31:0] row_reg;
    reg  [31:0] dout_reg;

    wire        write_row = A_MEN && A_WEN && (A_ADDR == watch_row);

    // Keep the watched row
    always @(posedge A_CLK) begin
        if (write_row) begin
            row_reg <= A_DIN;
        end
    end

    // Read on port B
    always @(posedge B_CLK) begin
        if (B_MEN && B_REN) begin
            dout_reg <= ((B_ADDR == watch_row) && !write_row) ? row_reg : other_data;
        end
    end

    assign A_DOUT = 32'd0;
    assign B_DOUT = dout_reg;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
