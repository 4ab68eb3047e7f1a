// TX body memory proof harness

`include "atw_defs.vh"

module atw_tx_store_fv #(
    parameter CHECK_DATA = 1
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     port_rst,
    input wire [                `ATW_NUM_ENGINES-1:0] s_valid,
    input wire [    `ATW_NUM_ENGINES*`ATW_BWR_W-1:0] s_data,
    input wire                                     take,
    input wire [                               2:0] take_line,
    input wire [                    `ATW_NUM_TXQ-1:0] drop,
    input wire                                     build_done,
    input wire                                     rd_en,
    input wire [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] rd_addr,
    input wire [`ATW_TXB_SLOT_W+`ATW_TXB_INDEX_W-1:0] watch,
    input wire [                               2:0] watch_line
);

    localparam NE = `ATW_NUM_ENGINES;
    localparam NQ = `ATW_NUM_TXQ;
    localparam NS = `ATW_TXB_SLOTS;
    localparam SW = `ATW_TXB_SLOT_W;
    localparam XW = `ATW_TXB_INDEX_W;
    localparam WW = `ATW_BWR_W;
    localparam DW = `ATW_TXB_DATA_W;

    wire [   NE-1:0] s_ready;
    wire [   NQ-1:0] line_full;
    wire [   SW-1:0] take_slot;
    wire [   DW-1:0] rd_data;

    atw_tx_store dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_rst  (port_rst),
        .s_valid   (s_valid),
        .s_data    (s_data),
        .s_ready   (s_ready),
        .line_full (line_full),
        .take      (take),
        .take_line (take_line),
        .take_slot (take_slot),
        .drop      (drop),
        .build_done(build_done),
        .rd_en     (rd_en),
        .rd_addr   (rd_addr),
        .rd_data   (rd_data)
    );

    // Start in reset
    reg started_reg = 1'b0;
    reg [SW+XW-1:0] watch_reg;
    reg [2:0] watch_line_reg;

    always @(posedge clk) begin
        started_reg    <= 1'b1;
        watch_reg      <= watch;
        watch_line_reg <= watch_line;
    end

    wire checking = started_reg && rst_n && !port_rst;

    // Take the word of the engine whose valid and ready are both high
    wire [NE-1:0] fire = s_valid & s_ready;
    reg  [WW-1:0] word;
    integer e;

    always @(*) begin
        word = s_data[0+:WW];
        for (e = NE - 1; e >= 0; e = e - 1) begin
            if (fire[e]) begin
                word = s_data[e*WW+:WW];
            end
        end
    end

    wire          write = (|fire) && !port_rst;
    wire [   2:0] line = word[`ATW_W_LINE];
    wire [XW-1:0] index = word[`ATW_W_INDEX];
    wire          last = word[`ATW_W_LAST];

    // Follow the lines and the builder from the interface
    reg [     NQ-1:0] open_reg;
    reg [     NQ-1:0] full_reg;
    reg [  NQ*XW-1:0] next_reg;
    reg               hold_reg;
    reg [     SW-1:0] hold_slot_reg;
    reg [        2:0] hold_line_reg;
    integer q;

    wire take_body = take && open_reg[take_line];

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            open_reg <= {NQ{1'b0}};
            full_reg <= {NQ{1'b0}};
            hold_reg <= 1'b0;
        end else begin
            if (build_done) begin
                hold_reg <= 1'b0;
            end
            for (q = 0; q < NQ; q = q + 1) begin
                if (drop[q]) begin
                    open_reg[q] <= 1'b0;
                    full_reg[q] <= 1'b0;
                end
            end
            if (take_body) begin
                hold_reg             <= 1'b1;
                hold_slot_reg        <= take_slot;
                hold_line_reg        <= take_line;
                open_reg[take_line]  <= 1'b0;
                full_reg[take_line]  <= 1'b0;
            end
            if (write) begin
                if (index == {XW{1'b0}}) begin
                    open_reg[line] <= 1'b1;
                end
                full_reg[line]            <= last;
                next_reg[line*XW+:XW]     <= index + 1'b1;
            end
        end
    end

    // Keep the watched word of the watched line's body
    reg [DW-1:0] body_data_reg;
    reg          body_valid_reg;
    reg [DW-1:0] held_data_reg;
    reg          held_valid_reg;

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            body_valid_reg <= 1'b0;
            held_valid_reg <= 1'b0;
        end else begin
            if (take_body) begin
                held_valid_reg <= (take_line == watch_line) && body_valid_reg;
                held_data_reg  <= body_data_reg;
            end
            if (write && (line == watch_line)) begin
                if (index == watch[XW-1:0]) begin
                    body_valid_reg <= 1'b1;
                    body_data_reg  <= word[`ATW_W_DATA];
                end else if (index == {XW{1'b0}}) begin
                    body_valid_reg <= 1'b0;
                end
            end
        end
    end

    reg          read_check_reg;
    reg [DW-1:0] read_expect_reg;

    always @(posedge clk) begin
        read_check_reg  <= checking && rd_en && (rd_addr == watch) && held_valid_reg;
        read_expect_reg <= held_data_reg;
    end

    // Watch the same row in every column of macros
    localparam COLUMNS = (DW + 31) / 32;
    wire [5:0] ROW = {{(6 - SW - XW) {1'b0}}, watch};

    generate
        if (COLUMNS > 1) begin : g_second
            always @(*) begin
                assume (dut.u_ram.g_macro.g_bank[0].g_col[1].g_64.u_sram.watch_row == ROW);
            end
        end
    endgenerate

    // Engines write whole bodies in order, one per line, and the builder
    // takes or drops only whole bodies and reads only the slot it holds
    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end else begin
            assume (watch == watch_reg);
            assume (watch_line == watch_line_reg);
        end
        assume (watch_line < NQ);
        assume (dut.u_ram.g_macro.g_bank[0].g_col[0].g_64.u_sram.watch_row == ROW);
        if (write) begin
            assume (line < NQ);
            if (index == {XW{1'b0}}) begin
                assume (!open_reg[line]);
            end else begin
                assume (open_reg[line] && !full_reg[line] && (index == next_reg[line*XW+:XW]));
            end
            if (index == {XW{1'b1}}) begin
                assume (last);
            end
        end
        if (take) begin
            assume (take_line < NQ);
            assume (!hold_reg || build_done);
            assume (full_reg[take_line] || !open_reg[take_line]);
            assume (!drop[take_line]);
        end
        assume ((drop & open_reg & ~full_reg) == {NQ{1'b0}});
        if (rd_en) begin
            assume (hold_reg && (rd_addr[SW+XW-1:XW] == hold_slot_reg));
        end
    end

    // Count the owners of every slot
    reg [NS-1:0] owned;
    reg          owned_twice;

    always @(*) begin
        owned       = {NS{1'b0}};
        owned_twice = 1'b0;
        for (q = 0; q < NQ; q = q + 1) begin
            if (dut.open_reg[q]) begin
                owned_twice = owned_twice || owned[dut.slot_reg[q*SW+:SW]];
                owned[dut.slot_reg[q*SW+:SW]] = 1'b1;
            end
        end
        if (dut.hold_reg) begin
            owned_twice = owned_twice || owned[dut.hold_slot_reg];
            owned[dut.hold_slot_reg] = 1'b1;
        end
    end

    wire [SW-1:0] wr_slot = dut.wr_addr[SW+XW-1:XW];

    // Check ownership and the words the builder reads
    always @(*) begin
        if (checking) begin
            assert (dut.open_reg == open_reg);
            assert (line_full == full_reg);
            assert (dut.hold_reg == hold_reg);
            if (hold_reg) begin
                assert (dut.hold_slot_reg == hold_slot_reg);
            end

            // One engine at a time has the port
            assert ((s_ready & (s_ready - 1'b1)) == {NE{1'b0}});
            assert (dut.write == write);

            // Every used slot has exactly one owner, a body opens a free slot
            assert (!owned_twice);
            assert (owned == dut.used_reg);
            if (write && (index == {XW{1'b0}})) begin
                assert (dut.free_found);
                assert (!dut.used_reg[wr_slot]);
            end

            // A write stays in the slot of its own line
            if (write) begin
                assert (dut.wr_addr[XW-1:0] == index);
                if (index != {XW{1'b0}}) begin
                    assert (wr_slot == dut.slot_reg[line*SW+:SW]);
                end
                assert (!(dut.hold_reg && (wr_slot == dut.hold_slot_reg)));
                for (q = 0; q < NQ; q = q + 1) begin
                    if (q != line) begin
                        assert (!(dut.open_reg[q] && (dut.slot_reg[q*SW+:SW] == wr_slot)));
                    end
                end
            end
        end

        // The builder reads the word written for the request it holds
        if (CHECK_DATA && started_reg && rst_n && read_check_reg) begin
            assert (rd_data == read_expect_reg);
        end
    end

endmodule
