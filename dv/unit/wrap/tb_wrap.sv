// Common wrapper unit testbench

module tb_wrap;

    localparam CYCLES = 30000;
    localparam WATCHDOG = 100000;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    int     seed = 1;
    int     errors = 0;
    int     checks = 0;
    longint cycle = 0;

    task automatic fail(string text);
        errors++;
        if (errors <= 20) $display("ERROR: cycle %0d %s", cycle, text);
    endtask

    // FIFOs: flops, RAM with power-of-two depth, RAM with odd depth
    logic         clear;
    logic         push_valid;
    logic         pop_ready;
    logic [699:0] push_data;

    logic         small_ready;
    logic         small_valid;
    logic [7:0]   small_data;
    logic [3:0]   small_level;
    logic         wide_ready;
    logic         wide_valid;
    logic [699:0] wide_data;
    logic [4:0]   wide_level;
    logic         odd_ready;
    logic         odd_valid;
    logic [299:0] odd_data;
    logic [4:0]   odd_level;

    atw_fifo #(.WIDTH(8), .DEPTH(9)) u_fifo_small (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (clear),
        .s_valid(push_valid),
        .s_ready(small_ready),
        .s_data (push_data[7:0]),
        .m_valid(small_valid),
        .m_ready(pop_ready),
        .m_data (small_data),
        .level  (small_level)
    );

    atw_fifo #(.WIDTH(700), .DEPTH(16)) u_fifo_wide (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (clear),
        .s_valid(push_valid),
        .s_ready(wide_ready),
        .s_data (push_data),
        .m_valid(wide_valid),
        .m_ready(pop_ready),
        .m_data (wide_data),
        .level  (wide_level)
    );

    atw_fifo #(.WIDTH(300), .DEPTH(20)) u_fifo_odd (
        .clk    (clk),
        .rst_n  (rst_n),
        .clear  (clear),
        .s_valid(push_valid),
        .s_ready(odd_ready),
        .s_data (push_data[299:0]),
        .m_valid(odd_valid),
        .m_ready(pop_ready),
        .m_data (odd_data),
        .level  (odd_level)
    );

    logic [699:0] small_queue[$];
    logic [699:0] wide_queue[$];
    logic [699:0] odd_queue[$];
    int           pops = 0;
    int           full_seen = 0;

    task automatic check_fifo(string name, int depth, int level, bit ready, bit valid,
                              logic [699:0] data, int width, ref logic [699:0] queue[$]);
        logic [699:0] mask;
        mask = (700'd1 << width) - 1;
        checks++;
        if (level != queue.size()) fail($sformatf("%s level %0d, model %0d", name, level, queue.size()));
        if (ready != (queue.size() < depth && !clear)) fail($sformatf("%s s_ready %b at level %0d", name, ready, queue.size()));
        if (valid != (queue.size() != 0)) fail($sformatf("%s m_valid %b at level %0d", name, valid, queue.size()));
        if (valid && queue.size() != 0 && (data & mask) !== (queue[0] & mask)) fail($sformatf("%s head data differs", name));
        if (queue.size() == depth) full_seen++;
    endtask

    task automatic update_fifo(bit ready, bit valid, ref logic [699:0] queue[$]);
        if (clear) begin
            queue = {};
        end else begin
            if (valid && pop_ready) begin
                void'(queue.pop_front());
                pops++;
            end
            if (push_valid && ready) queue.push_back(push_data);
        end
    endtask

    // RAMs on each macro branch and on flops
    localparam int NUM_RAM1 = 6;
    localparam int NUM_RAM2 = 4;
    localparam int RAM1_DEPTH[NUM_RAM1] = '{60, 512, 3000, 200, 1216, 300};
    localparam int RAM1_WIDTH[NUM_RAM1] = '{100, 64, 70, 16, 64, 64};
    localparam int RAM2_DEPTH[NUM_RAM2] = '{60, 500, 2000, 200};
    localparam int RAM2_WIDTH[NUM_RAM2] = '{100, 40, 40, 16};

    logic        ram1_en[NUM_RAM1];
    logic        ram1_we[NUM_RAM1];
    logic [11:0] ram1_addr[NUM_RAM1];
    logic [99:0] ram1_wdata[NUM_RAM1];
    logic [99:0] ram1_rdata[NUM_RAM1];
    logic        ram2_wr_en[NUM_RAM2];
    logic [10:0] ram2_wr_addr[NUM_RAM2];
    logic [99:0] ram2_wr_data[NUM_RAM2];
    logic        ram2_rd_en[NUM_RAM2];
    logic [10:0] ram2_rd_addr[NUM_RAM2];
    logic [99:0] ram2_rd_data[NUM_RAM2];

    genvar g;
    generate
        for (g = 0; g < NUM_RAM1; g++) begin : g_ram1
            localparam int AW = $clog2(RAM1_DEPTH[g]);
            wire [RAM1_WIDTH[g]-1:0] rdata;
            atw_ram_1p #(.WIDTH(RAM1_WIDTH[g]), .DEPTH(RAM1_DEPTH[g])) u_ram (
                .clk  (clk),
                .en   (ram1_en[g]),
                .we   (ram1_we[g]),
                .addr (ram1_addr[g][AW-1:0]),
                .wdata(ram1_wdata[g][RAM1_WIDTH[g]-1:0]),
                .rdata(rdata)
            );
            assign ram1_rdata[g] = 100'(rdata);
        end
        for (g = 0; g < NUM_RAM2; g++) begin : g_ram2
            localparam int AW = $clog2(RAM2_DEPTH[g]);
            wire [RAM2_WIDTH[g]-1:0] rdata;
            atw_ram_2p #(.WIDTH(RAM2_WIDTH[g]), .DEPTH(RAM2_DEPTH[g])) u_ram (
                .clk    (clk),
                .wr_en  (ram2_wr_en[g]),
                .wr_addr(ram2_wr_addr[g][AW-1:0]),
                .wr_data(ram2_wr_data[g][RAM2_WIDTH[g]-1:0]),
                .rd_en  (ram2_rd_en[g]),
                .rd_addr(ram2_rd_addr[g][AW-1:0]),
                .rd_data(rdata)
            );
            assign ram2_rd_data[g] = 100'(rdata);
        end
    endgenerate

    logic [99:0] ram1_model[NUM_RAM1][int];
    logic [99:0] ram2_model[NUM_RAM2][int];
    logic [99:0] ram1_expect[NUM_RAM1];
    logic [99:0] ram2_expect[NUM_RAM2];
    bit          ram1_check[NUM_RAM1];
    bit          ram2_check[NUM_RAM2];
    int          ram_reads = 0;
    int          collisions = 0;

    // Arbiter against a round-robin model
    localparam ARB_N = 5;
    logic [ARB_N-1:0] arb_req;
    logic             arb_advance;
    logic [ARB_N-1:0] arb_grant;
    logic [2:0]       arb_index;
    logic             arb_valid;
    int               arb_pointer;

    atw_rr_arb #(.N(ARB_N)) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (arb_req),
        .advance    (arb_advance),
        .grant      (arb_grant),
        .grant_index(arb_index),
        .grant_valid(arb_valid)
    );

    // Synchronizer delay
    logic [3:0] sync_in;
    logic [3:0] sync_out;
    logic [3:0] sync_history[$];

    atw_cdc_sync #(.WIDTH(4), .STAGES(3)) u_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (sync_in),
        .q    (sync_out)
    );

    // CRC against a bitwise reference
    logic [31:0] crc_in;
    logic [15:0] crc_data;
    logic        crc_one_byte;
    logic [31:0] crc_out;

    atw_crc32_16 u_crc (
        .crc_in  (crc_in),
        .data    (crc_data),
        .one_byte(crc_one_byte),
        .crc_out (crc_out)
    );

    function automatic logic [31:0] crc_byte(logic [31:0] crc, logic [7:0] value);
        crc = crc ^ {24'd0, value};
        for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
        return crc;
    endfunction

    task automatic check_crc();
        string       text;
        logic [31:0] crc;
        text = "123456789";
        crc = 32'hFFFF_FFFF;
        for (int i = 0; i < 9; i += 2) begin
            crc_in = crc;
            crc_data = {text[i], (i + 1 < 9) ? text[i+1] : 8'h00};
            crc_one_byte = (i + 1 >= 9);
            #1;
            crc = crc_out;
        end
        checks++;
        if (~crc !== 32'hCBF4_3926) fail($sformatf("CRC-32 of \"123456789\" is %h", ~crc));
        for (int k = 0; k < 2000; k++) begin
            crc_in = $urandom;
            crc_data = $urandom;
            crc_one_byte = $urandom;
            #1;
            crc = crc_byte(crc_in, crc_data[15:8]);
            if (!crc_one_byte) crc = crc_byte(crc, crc_data[7:0]);
            checks++;
            if (crc_out !== crc) fail($sformatf("CRC step %h %h %b gave %h, reference %h",
                                                crc_in, crc_data, crc_one_byte, crc_out, crc));
        end
        $display("tb_wrap: CRC checked");
    endtask

    // Watchdog
    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
    end

    initial begin
        int mode;
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("tb_wrap: seed %0d", seed);

        clear = 0;
        push_valid = 0;
        pop_ready = 0;
        push_data = '0;
        arb_req = '0;
        arb_advance = 0;
        sync_in = '0;
        for (int i = 0; i < NUM_RAM1; i++) begin
            ram1_en[i] = 0;
            ram1_we[i] = 0;
            ram1_addr[i] = '0;
            ram1_wdata[i] = '0;
            ram1_check[i] = 0;
        end
        for (int i = 0; i < NUM_RAM2; i++) begin
            ram2_wr_en[i] = 0;
            ram2_rd_en[i] = 0;
            ram2_wr_addr[i] = '0;
            ram2_rd_addr[i] = '0;
            ram2_wr_data[i] = '0;
            ram2_check[i] = 0;
        end

        check_crc();

        repeat (3) @(posedge clk);
        @(negedge clk);
        rst_n = 1;
        arb_pointer = 0;
        for (int i = 0; i < 3; i++) sync_history.push_back('0);

        for (int c = 0; c < CYCLES; c++) begin
            @(negedge clk);
            cycle++;

            // Compare with the models
            check_fifo("fifo 8x9", 9, small_level, small_ready, small_valid, 700'(small_data), 8, small_queue);
            check_fifo("fifo 700x16", 16, wide_level, wide_ready, wide_valid, wide_data, 700, wide_queue);
            check_fifo("fifo 300x20", 20, odd_level, odd_ready, odd_valid, 700'(odd_data), 300, odd_queue);
            for (int i = 0; i < NUM_RAM1; i++) begin
                if (ram1_check[i]) begin
                    checks++;
                    ram_reads++;
                    if (ram1_rdata[i] !== ram1_expect[i]) fail($sformatf("ram_1p %0d read %h, model %h", i, ram1_rdata[i], ram1_expect[i]));
                end
                ram1_check[i] = 0;
            end
            for (int i = 0; i < NUM_RAM2; i++) begin
                if (ram2_check[i]) begin
                    checks++;
                    ram_reads++;
                    if (ram2_rd_data[i] !== ram2_expect[i]) fail($sformatf("ram_2p %0d read %h, model %h", i, ram2_rd_data[i], ram2_expect[i]));
                end
                ram2_check[i] = 0;
            end
            checks++;
            if (sync_out !== sync_history[0]) fail($sformatf("synchronizer gave %h, input three cycles ago %h", sync_out, sync_history[0]));

            // New inputs, with phases that fill and drain the FIFOs
            mode = (c / 1500) % 3;
            push_valid = ($urandom % 4) != 0;
            pop_ready = (mode == 0) ? ($urandom % 4 == 0) : (mode == 1) ? ($urandom % 2 == 0) : ($urandom % 5 != 0);
            push_data = {22{$urandom}};
            clear = ($urandom % 700) == 0;

            for (int i = 0; i < NUM_RAM1; i++) begin
                int address;
                address = $urandom % RAM1_DEPTH[i];
                ram1_en[i] = $urandom % 3 != 0;
                ram1_we[i] = $urandom % 2;
                ram1_addr[i] = 12'(address);
                ram1_wdata[i] = {4{$urandom}} & ((100'd1 << RAM1_WIDTH[i]) - 1);
                if (ram1_en[i] && !ram1_we[i] && ram1_model[i].exists(address)) begin
                    ram1_expect[i] = ram1_model[i][address];
                    ram1_check[i] = 1;
                end
                if (ram1_en[i] && ram1_we[i]) ram1_model[i][address] = ram1_wdata[i];
            end
            for (int i = 0; i < NUM_RAM2; i++) begin
                int wr_address;
                int rd_address;
                wr_address = $urandom % RAM2_DEPTH[i];
                rd_address = ($urandom % 4 == 0) ? wr_address : $urandom % RAM2_DEPTH[i];
                ram2_wr_en[i] = $urandom % 2;
                ram2_rd_en[i] = $urandom % 2;
                ram2_wr_addr[i] = 11'(wr_address);
                ram2_rd_addr[i] = 11'(rd_address);
                ram2_wr_data[i] = {4{$urandom}} & ((100'd1 << RAM2_WIDTH[i]) - 1);
                if (ram2_rd_en[i] && ram2_model[i].exists(rd_address)) begin
                    ram2_expect[i] = ram2_model[i][rd_address];
                    ram2_check[i] = 1;
                    if (ram2_wr_en[i] && wr_address == rd_address) collisions++;
                end
                if (ram2_wr_en[i]) ram2_model[i][wr_address] = ram2_wr_data[i];
            end

            arb_req = $urandom;
            arb_advance = $urandom % 3 != 0;
            sync_in = $urandom;
            #1;

            // Arbiter: first requester at or after the pointer
            begin
                int expect_index;
                expect_index = -1;
                for (int k = 0; k < ARB_N; k++) begin
                    if (expect_index < 0 && arb_req[(arb_pointer + k) % ARB_N]) expect_index = (arb_pointer + k) % ARB_N;
                end
                checks++;
                if (arb_valid !== (expect_index >= 0) ||
                    (expect_index >= 0 && (arb_index !== 3'(expect_index) || arb_grant !== ARB_N'(1 << expect_index))) ||
                    (expect_index < 0 && arb_grant !== '0))
                    fail($sformatf("arbiter req %b pointer %0d gave grant %b index %0d", arb_req, arb_pointer, arb_grant, arb_index));
                if (arb_advance && expect_index >= 0) arb_pointer = (expect_index + 1) % ARB_N;
            end

            update_fifo(small_ready, small_valid, small_queue);
            update_fifo(wide_ready, wide_valid, wide_queue);
            update_fifo(odd_ready, odd_valid, odd_queue);
            void'(sync_history.pop_front());
            sync_history.push_back(sync_in);

            if (c % 10000 == 0) $display("tb_wrap: cycle %0d, %0d checks, %0d errors", c, checks, errors);
        end

        $display("tb_wrap: %0d checks, %0d FIFO pops, %0d cycles at full, %0d RAM reads (%0d same-address), %0d errors",
                 checks, pops, full_seen, ram_reads, collisions, errors);
        if (pops < 10000 || full_seen < 100 || ram_reads < 10000 || collisions < 100) begin
            $display("ERROR: too little traffic");
            errors++;
        end
        if (errors == 0) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
            $fatal(1);
        end
        $finish;
    end

endmodule
