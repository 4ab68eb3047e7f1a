// Few-row model of the 64x32 two-port SRAM macro

// Rows 0 to ROWS - 1 are stored. A read of any other row, or of a row that
// port A writes in the same cycle, returns a free value.
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_64x32_c2 (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        B_CLK,
    input  wire        B_MEN,
    input  wire        B_WEN,
    input  wire        B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT
);

    localparam ROWS = 8;

    // Left undriven, so free
    wire [31:0] other_data;

    reg  [31:0] row_reg  [0:ROWS-1];
    reg  [31:0] dout_reg;

    wire        write = A_MEN && A_WEN;

    // Keep the stored rows
    always @(posedge A_CLK) begin
        if (write && (A_ADDR < ROWS)) begin
            row_reg[A_ADDR[2:0]] <= A_DIN;
        end
    end

    // Read on port B
    always @(posedge B_CLK) begin
        if (B_MEN && B_REN) begin
            dout_reg <= ((B_ADDR < ROWS) && !(write && (A_ADDR == B_ADDR))) ? row_reg[B_ADDR[2:0]] : other_data;
        end
    end

    assign A_DOUT = 32'd0;
    assign B_DOUT = dout_reg;

endmodule
/* verilator lint_on UNUSEDSIGNAL */
