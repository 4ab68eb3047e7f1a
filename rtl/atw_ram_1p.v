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
    localparam MACRO_WIDTH = 64;
    localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam MAX_BANKS = 8;

    // Macro heights in um of the 64-bit single-port macros, 64 to 2048 rows
    function integer macro_height;
        input integer rows;
        begin
            macro_height = (rows <= 64) ? 6436 : (rows <= 256) ? 11878 : (rows <= 512) ? 19134 :
                           (rows <= 1024) ? 33646 : 62670;
        end
    endfunction

    // Smallest macro that holds the rows, and the largest that they fill
    function integer macro_above;
        input integer rows;
        begin
            macro_above = (rows <= 64) ? 64 : (rows <= 256) ? 256 : (rows <= 512) ? 512 :
                          (rows <= 1024) ? 1024 : 2048;
        end
    endfunction

    function integer macro_below;
        input integer rows;
        begin
            macro_below = (rows >= 2048) ? 2048 : (rows >= 1024) ? 1024 : (rows >= 512) ? 512 :
                          (rows >= 256) ? 256 : 64;
        end
    endfunction

    // Rows of each bank: split off the largest macro the rest fills while
    // that and one macro for the remainder are shorter than a single macro
    function integer bank_rows;
        input integer depth;
        input integer index;
        integer left;
        integer k;
        integer rows;
        integer split_height;
        begin
            left = depth;
            bank_rows = 0;
            for (k = 0; k < MAX_BANKS; k = k + 1) begin
                if (left <= 0) begin
                    rows = 0;
                end else if (left > 2048) begin
                    rows = 2048;
                end else begin
                    split_height = macro_height(macro_below(left));
                    if (left > macro_below(left)) begin
                        split_height = split_height + macro_height(macro_above(left - macro_below(left)));
                    end
                    rows = (left > 64 && split_height < macro_height(macro_above(left))) ?
                        macro_below(left) : macro_above(left);
                end
                if (k == index) begin
                    bank_rows = rows;
                end
                left = left - rows;
            end
        end
    endfunction

    function integer bank_base;
        input integer depth;
        input integer index;
        integer k;
        begin
            bank_base = 0;
            for (k = 0; k < index; k = k + 1) begin
                bank_base = bank_base + bank_rows(depth, k);
            end
        end
    endfunction

    function integer bank_count;
        input integer depth;
        integer k;
        begin
            bank_count = 0;
            for (k = 0; k < MAX_BANKS; k = k + 1) begin
                if (bank_rows(depth, k) > 0) begin
                    bank_count = k + 1;
                end
            end
        end
    endfunction

    localparam BANKS = bank_count(DEPTH);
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
            localparam ADDR_WIDE_W = ((ADDR_W > 11) ? ADDR_W : 11) + 1;
            wire [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
            wire [BANKS*COLUMNS*MACRO_WIDTH-1:0] dout_all;
            wire [ADDR_WIDE_W-1:0] addr_wide;
            wire [BANKS-1:0] bank_hit;
            reg  [BANK_W-1:0] bank;
            reg  [BANK_W-1:0] bank_reg;
            integer k;

            assign wdata_wide = {{(COLUMNS*MACRO_WIDTH-WIDTH){1'b0}}, wdata};
            assign addr_wide = {{(ADDR_WIDE_W-ADDR_W){1'b0}}, addr};

            // Encode the bank that holds the address
            always @(*) begin
                bank = {BANK_W{1'b0}};
                for (k = 0; k < BANKS; k = k + 1) begin
                    if (bank_hit[k]) begin
                        bank = k[BANK_W-1:0];
                    end
                end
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
                localparam ROWS = bank_rows(DEPTH, b);
                localparam integer BASE = bank_base(DEPTH, b);
                localparam ROW_W = $clog2(ROWS);

                // Banks are aligned to their own size, so the row is the low address bits
                wire [ROW_W-1:0] row = addr_wide[ROW_W-1:0];
                wire bank_en = en && bank_hit[b];

                assign bank_hit[b] = (addr_wide[ADDR_WIDE_W-1:ROW_W] == BASE[ADDR_WIDE_W-1:ROW_W]);

                for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
                    wire [MACRO_WIDTH-1:0] din = wdata_wide[c*MACRO_WIDTH +: MACRO_WIDTH];
                    wire [MACRO_WIDTH-1:0] dout;
                    if (ROWS == 64) begin : g_64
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
                            .A_BIST_ADDR(6'd0),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (ROWS == 256) begin : g_256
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
                            .A_BIST_ADDR(8'd0),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (ROWS == 512) begin : g_512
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
                            .A_BIST_ADDR(9'd0),
                            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
                        );
                    end else if (ROWS == 1024) begin : g_1024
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
                            .A_BIST_ADDR(10'd0),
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
                            .A_BIST_ADDR(11'd0),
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
