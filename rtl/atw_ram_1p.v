// Single-port RAM

module atw_ram_1p #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter FORCE_MACRO = 0,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [WIDTH-1:0]  wdata,
    output wire [WIDTH-1:0]  rdata
);

    localparam BITS = WIDTH * DEPTH;

    // Pick the macro depth from the array depth
    localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 :
                             (DEPTH <= 1024) ? 1024 : 2048;
    localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam MACRO_WIDTH = 64;
    localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    generate
`ifdef ATW_RAM_FLOPS
        if (1) begin : g_flops
`else
        if (!FORCE_MACRO && (BITS <= 4096)) begin : g_flops
`endif
            reg [WIDTH-1:0] mem [0:DEPTH-1];
            reg [WIDTH-1:0] rdata_reg;

            always @(posedge clk) begin
                if (en) begin
                    if (we) begin
                        mem[addr] <= wdata;
                    end else begin
                        rdata_reg <= mem[addr];
                    end
                end
            end

            assign rdata = rdata_reg;
        end else begin : g_macro
            wire [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
            wire [BANKS*COLUMNS*MACRO_WIDTH-1:0] dout_all;
            wire [BANK_W-1:0] bank;
            wire [MACRO_ADDR_W-1:0] row;
            reg  [BANK_W-1:0] bank_reg;

            assign wdata_wide = {{(COLUMNS*MACRO_WIDTH-WIDTH){1'b0}}, wdata};

            if (BANKS > 1) begin : g_split
                wire [BANK_W+MACRO_ADDR_W-1:0] addr_wide = {{(BANK_W+MACRO_ADDR_W-ADDR_W){1'b0}}, addr};
                assign bank = addr_wide[BANK_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
                assign row = addr_wide[MACRO_ADDR_W-1:0];
            end else begin : g_single
                assign bank = 1'b0;
                assign row = {{(MACRO_ADDR_W-ADDR_W){1'b0}}, addr};
            end

            // Remember the bank for the output mux
            always @(posedge clk) begin
                if (en && !we) begin
                    bank_reg <= bank;
                end
            end

            genvar b;
            genvar c;
            for (b = 0; b < BANKS; b = b + 1) begin : g_bank
                wire bank_en = en && (bank == b);
                for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
                    wire [MACRO_WIDTH-1:0] din = wdata_wide[c*MACRO_WIDTH +: MACRO_WIDTH];
                    wire [MACRO_WIDTH-1:0] dout;
                    if (MACRO_DEPTH == 64) begin : g_64
                        RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (bank_en),
                            .A_WEN      (we),
                            .A_REN      (~we),
                            .A_ADDR     (row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (dout),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (MACRO_DEPTH == 256) begin : g_256
                        RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (bank_en),
                            .A_WEN      (we),
                            .A_REN      (~we),
                            .A_ADDR     (row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (dout),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (MACRO_DEPTH == 512) begin : g_512
                        RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (bank_en),
                            .A_WEN      (we),
                            .A_REN      (~we),
                            .A_ADDR     (row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (dout),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (MACRO_DEPTH == 1024) begin : g_1024
                        RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (bank_en),
                            .A_WEN      (we),
                            .A_REN      (~we),
                            .A_ADDR     (row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (dout),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else begin : g_2048
                        RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (bank_en),
                            .A_WEN      (we),
                            .A_REN      (~we),
                            .A_ADDR     (row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (dout),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end
                    assign dout_all[(b*COLUMNS+c)*MACRO_WIDTH +: MACRO_WIDTH] = dout;
                end
            end

            // Columns past WIDTH are padding
            /* verilator lint_off UNUSEDSIGNAL */
            wire [COLUMNS*MACRO_WIDTH-1:0] dout_bank = dout_all[bank_reg*COLUMNS*MACRO_WIDTH +: COLUMNS*MACRO_WIDTH];
            /* verilator lint_on UNUSEDSIGNAL */
            assign rdata = dout_bank[WIDTH-1:0];
        end
    endgenerate

endmodule
