// Two-port RAM, one write and one read

module atw_ram_2p #(
    parameter WIDTH = 32,
    parameter DEPTH = 64,
    parameter FORCE_MACRO = 0,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [WIDTH-1:0]  wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [WIDTH-1:0]  rd_data
);

    localparam BITS = WIDTH * DEPTH;

    // Pick the macro depth from the array depth
    localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
    localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam MACRO_WIDTH = 32;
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
            reg [WIDTH-1:0] rd_data_reg;

            always @(posedge clk) begin
                if (wr_en) begin
                    mem[wr_addr] <= wr_data;
                end
                if (rd_en) begin
                    rd_data_reg <= mem[rd_addr];
                end
            end

            assign rd_data = rd_data_reg;
        end else begin : g_macro
            // Hold each write for one cycle before it reaches the macro and
            // forward it to a read of the same row. The macro read of a row
            // written in the same cycle is undefined, and the wrapper must
            // return the old data.
            reg              pend_valid_reg;
            reg [ADDR_W-1:0] pend_addr_reg;
            reg [WIDTH-1:0]  pend_data_reg;
            reg              forward_reg;
            reg [WIDTH-1:0]  forward_data_reg;
            reg [BANK_W-1:0] bank_reg;

            always @(posedge clk) begin
                pend_valid_reg <= wr_en;
                if (wr_en) begin
                    pend_addr_reg <= wr_addr;
                    pend_data_reg <= wr_data;
                end
                if (rd_en) begin
                    forward_reg <= pend_valid_reg && (pend_addr_reg == rd_addr);
                    forward_data_reg <= pend_data_reg;
                end
            end

            wire [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
            wire [BANKS*COLUMNS*MACRO_WIDTH-1:0] dout_all;
            wire [BANK_W-1:0] wr_bank;
            wire [BANK_W-1:0] rd_bank;
            wire [MACRO_ADDR_W-1:0] wr_row;
            wire [MACRO_ADDR_W-1:0] rd_row;

            assign wdata_wide = {{(COLUMNS*MACRO_WIDTH-WIDTH){1'b0}}, pend_data_reg};

            if (BANKS > 1) begin : g_split
                wire [BANK_W+MACRO_ADDR_W-1:0] wr_wide = {{(BANK_W+MACRO_ADDR_W-ADDR_W){1'b0}}, pend_addr_reg};
                wire [BANK_W+MACRO_ADDR_W-1:0] rd_wide = {{(BANK_W+MACRO_ADDR_W-ADDR_W){1'b0}}, rd_addr};
                assign wr_bank = wr_wide[BANK_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
                assign rd_bank = rd_wide[BANK_W+MACRO_ADDR_W-1:MACRO_ADDR_W];
                assign wr_row = wr_wide[MACRO_ADDR_W-1:0];
                assign rd_row = rd_wide[MACRO_ADDR_W-1:0];
            end else begin : g_single
                assign wr_bank = 1'b0;
                assign rd_bank = 1'b0;
                assign wr_row = {{(MACRO_ADDR_W-ADDR_W){1'b0}}, pend_addr_reg};
                assign rd_row = {{(MACRO_ADDR_W-ADDR_W){1'b0}}, rd_addr};
            end

            always @(posedge clk) begin
                if (rd_en) begin
                    bank_reg <= rd_bank;
                end
            end

            genvar b;
            genvar c;

            // Port A only writes, its data output is left open
            /* verilator lint_off PINCONNECTEMPTY */
            for (b = 0; b < BANKS; b = b + 1) begin : g_bank
                wire write_bank = pend_valid_reg && (wr_bank == b);
                wire read_bank = rd_en && (rd_bank == b);
                for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
                    wire [MACRO_WIDTH-1:0] din = wdata_wide[c*MACRO_WIDTH +: MACRO_WIDTH];
                    wire [MACRO_WIDTH-1:0] dout;
                    if (MACRO_DEPTH == 64) begin : g_64
                        RM_IHPSG13_2P_64x32_c2 u_sram (
                            .A_CLK (clk),
                            .A_MEN (write_bank),
                            .A_WEN (write_bank),
                            .A_REN (1'b0),
                            .A_ADDR(wr_row),
                            .A_DIN (din),
                            .A_DLY (1'b1),
                            .A_DOUT(),
                            .B_CLK (clk),
                            .B_MEN (read_bank),
                            .B_WEN (1'b0),
                            .B_REN (read_bank),
                            .B_ADDR(rd_row),
                            .B_DIN ({MACRO_WIDTH{1'b0}}),
                            .B_DLY (1'b1),
                            .B_DOUT(dout)
                        );
                    end else if (MACRO_DEPTH == 256) begin : g_256
                        RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (write_bank),
                            .A_WEN      (write_bank),
                            .A_REN      (1'b0),
                            .A_ADDR     (wr_row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                            .B_CLK      (clk),
                            .B_MEN      (read_bank),
                            .B_WEN      (1'b0),
                            .B_REN      (read_bank),
                            .B_ADDR     (rd_row),
                            .B_DIN      ({MACRO_WIDTH{1'b0}}),
                            .B_DLY      (1'b1),
                            .B_DOUT     (dout),
                            .B_BM       ({MACRO_WIDTH{1'b0}}),
                            .B_BIST_CLK (1'b0),
                            .B_BIST_EN  (1'b0),
                            .B_BIST_MEN (1'b0),
                            .B_BIST_WEN (1'b0),
                            .B_BIST_REN (1'b0),
                            .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (MACRO_DEPTH == 512) begin : g_512
                        RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (write_bank),
                            .A_WEN      (write_bank),
                            .A_REN      (1'b0),
                            .A_ADDR     (wr_row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                            .B_CLK      (clk),
                            .B_MEN      (read_bank),
                            .B_WEN      (1'b0),
                            .B_REN      (read_bank),
                            .B_ADDR     (rd_row),
                            .B_DIN      ({MACRO_WIDTH{1'b0}}),
                            .B_DLY      (1'b1),
                            .B_DOUT     (dout),
                            .B_BM       ({MACRO_WIDTH{1'b0}}),
                            .B_BIST_CLK (1'b0),
                            .B_BIST_EN  (1'b0),
                            .B_BIST_MEN (1'b0),
                            .B_BIST_WEN (1'b0),
                            .B_BIST_REN (1'b0),
                            .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else begin : g_1024
                        RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
                            .A_CLK      (clk),
                            .A_MEN      (write_bank),
                            .A_WEN      (write_bank),
                            .A_REN      (1'b0),
                            .A_ADDR     (wr_row),
                            .A_DIN      (din),
                            .A_DLY      (1'b1),
                            .A_DOUT     (),
                            .A_BM       ({MACRO_WIDTH{1'b1}}),
                            .A_BIST_CLK (1'b0),
                            .A_BIST_EN  (1'b0),
                            .A_BIST_MEN (1'b0),
                            .A_BIST_WEN (1'b0),
                            .A_BIST_REN (1'b0),
                            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                            .B_CLK      (clk),
                            .B_MEN      (read_bank),
                            .B_WEN      (1'b0),
                            .B_REN      (read_bank),
                            .B_ADDR     (rd_row),
                            .B_DIN      ({MACRO_WIDTH{1'b0}}),
                            .B_DLY      (1'b1),
                            .B_DOUT     (dout),
                            .B_BM       ({MACRO_WIDTH{1'b0}}),
                            .B_BIST_CLK (1'b0),
                            .B_BIST_EN  (1'b0),
                            .B_BIST_MEN (1'b0),
                            .B_BIST_WEN (1'b0),
                            .B_BIST_REN (1'b0),
                            .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
                            .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end
                    assign dout_all[(b*COLUMNS+c)*MACRO_WIDTH +: MACRO_WIDTH] = dout;
                end
            end

            /* verilator lint_on PINCONNECTEMPTY */

            // Columns past WIDTH are padding
            /* verilator lint_off UNUSEDSIGNAL */
            wire [COLUMNS*MACRO_WIDTH-1:0] dout_bank = dout_all[bank_reg*COLUMNS*MACRO_WIDTH +: COLUMNS*MACRO_WIDTH];
            /* verilator lint_on UNUSEDSIGNAL */
            assign rd_data = forward_reg ? forward_data_reg[WIDTH-1:0] : dout_bank[WIDTH-1:0];
        end
    endgenerate

endmodule
