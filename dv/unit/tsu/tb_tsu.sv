// TSU drop counter testbench

module tb_tsu;

    localparam ND = 2;
    localparam DEPTH = 4;
    localparam WATCHDOG = 100000;
    localparam FRAME_GAP = 24;
    localparam [`ATW_PORT_W-1:0] PORT = 3'd3;
    localparam [15:0] WINDOW = `ATW_WIN_PORT0 + 16'(PORT) * `ATW_WIN_PORT_STRIDE + `ATW_PWIN_TSU;
    localparam [7:0] OFS_PHASE_LATE = 8'h40;
    localparam [7:0] OFS_REC_DROP = 8'h44;
    localparam [7:0] OFS_SW_DROP = 8'h48;

    // Frames of each step
    localparam LATE_FRAMES = 5;
    localparam FULL_FRAMES = 10;
    localparam NO_ENGINE_FRAMES = 3;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    logic                         port_rst = 1'b0;
    logic                         reg_valid = 1'b0;
    logic                         reg_write = 1'b0;
    logic [`ATW_REG_ADDR_W-1:0]   reg_addr = '0;
    logic [`ATW_REG_DATA_W-1:0]   reg_wdata = '0;
    logic [`ATW_REG_DATA_W-1:0]   reg_rdata;
    logic                         reg_hit;
    logic [`ATW_TIME_W-1:0]       local_time = '0;
    logic [ND*`ATW_TIME_W-1:0]    dom_time = '0;
    logic                         tx_sof = 1'b0;
    logic [`ATW_HANDLE_W-1:0]     tx_handle = '0;
    logic [15:0]                  tx_seq = '0;
    logic                         tx_rec_req = 1'b0;
    logic                         tx_sw_req = 1'b0;
    logic                         tx_phase_valid = 1'b0;
    logic [`ATW_PHASE_W-1:0]      tx_phase = '0;
    logic                         tx_ts_valid;
    logic [`ATW_TS_W-1:0]         tx_ts_local;
    logic [`ATW_TS_W-1:0]         tx_ts_dom;
    logic [`ATW_TS_W-1:0]         rx_ts_local;
    logic [`ATW_TS_W-1:0]         rx_ts_dom;
    logic [`ATW_TS_W-1:0]         rx_sof_ts;
    logic [`ATW_EPOCH_W-1:0]      rx_ts_step_epoch;
    logic                         rx_ts_valid;
    logic [`ATW_NUM_ENGINES-1:0]  rec_valid;
    logic [`ATW_REC_W-1:0]        rec_data;
    logic [`ATW_NUM_ENGINES-1:0]  rec_ready = '0;
    logic [`ATW_IRQ_W-1:0]        irq_event;

    int seed = 1;
    int errors = 0;
    int checks = 0;

    atw_tsu #(
        .NUM_DOMAINS(ND),
        .FIFO_DEPTH (DEPTH)
    ) dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_index      (PORT),
        .port_rst        (port_rst),
        .port_epoch      ('0),
        .reg_valid       (reg_valid),
        .reg_write       (reg_write),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_rdata       (reg_rdata),
        .reg_hit         (reg_hit),
        .port_speed      (`ATW_SPEED_1G),
        .local_time      (local_time),
        .dom_time        (dom_time),
        .dom_step_epoch  ('0),
        .rx_sof          (1'b0),
        .rx_phase        ('0),
        .rx_meta_valid   (1'b0),
        .rx_meta_type    ('0),
        .rx_meta_dom     ('0),
        .rx_ts_valid     (rx_ts_valid),
        .rx_ts_local     (rx_ts_local),
        .rx_ts_dom       (rx_ts_dom),
        .rx_ts_step_epoch(rx_ts_step_epoch),
        .rx_sof_ts       (rx_sof_ts),
        .tx_sof          (tx_sof),
        .tx_handle       (tx_handle),
        .tx_seq          (tx_seq),
        .tx_dom          ('0),
        .tx_dom_epoch    ('0),
        .tx_rec_req      (tx_rec_req),
        .tx_sw_req       (tx_sw_req),
        .tx_sw_tag       (tx_seq),
        .tx_phase_valid  (tx_phase_valid),
        .tx_phase        (tx_phase),
        .tx_ts_valid     (tx_ts_valid),
        .tx_ts_local     (tx_ts_local),
        .tx_ts_dom       (tx_ts_dom),
        .rec_valid       (rec_valid),
        .rec_data        (rec_data),
        .rec_ready       (rec_ready),
        .irq_event       (irq_event)
    );

    // Advance every clock by 12.5 ns a cycle
    always @(posedge clk) begin
        local_time <= local_time + (`ATW_TIME_W'(25) << 31);
        for (int d = 0; d < ND; d++) begin
            dom_time[d*`ATW_TIME_W+:`ATW_TIME_W] <= local_time + (`ATW_TIME_W'(d + 1) << 62);
        end
    end

    task automatic reg_access(logic write, logic [7:0] offset, logic [31:0] wdata,
                              output logic [31:0] rdata);
        @(negedge clk);
        reg_valid = 1'b1;
        reg_write = write;
        reg_addr  = WINDOW + 16'(offset);
        reg_wdata = wdata;
        @(negedge clk);
        reg_valid = 1'b0;
        reg_write = 1'b0;
        rdata = reg_rdata;
    endtask

    task automatic expect_counter(string name, logic [7:0] offset, int expected);
        logic [31:0] value;
        reg_access(1'b0, offset, '0, value);
        checks++;
        if (value !== 32'(expected)) begin
            errors++;
            $display("ERROR: %s reads %0d, expected %0d", name, value, expected);
        end else begin
            $display("tb_tsu: %s = %0d", name, value);
        end
    endtask

    // Send one PHY TX frame start, with its phase strobe in the sof cycle or none
    task automatic send_frame(int engine, logic rec_req, logic sw_req, logic with_phase);
        @(negedge clk);
        tx_sof         = 1'b1;
        tx_seq         = tx_seq + 16'd1;
        tx_handle      = `ATW_HANDLE_W'(engine);
        tx_rec_req     = rec_req;
        tx_sw_req      = sw_req;
        tx_phase_valid = with_phase;
        tx_phase       = `ATW_PHASE_W'($urandom);
        @(negedge clk);
        tx_sof         = 1'b0;
        tx_phase_valid = 1'b0;
        repeat (FRAME_GAP) @(negedge clk);
    endtask

    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
    end

    initial begin
        logic [31:0] unused;
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("tb_tsu: seed %0d, FIFO depth %0d", seed, DEPTH);
        repeat (20) @(negedge clk);
        rst_n = 1'b1;
        repeat (5) @(negedge clk);

        // Check the reset values
        expect_counter("PHASE_LATE after reset", OFS_PHASE_LATE, 0);
        expect_counter("REC_DROP after reset", OFS_REC_DROP, 0);
        expect_counter("SW_DROP after reset", OFS_SW_DROP, 0);

        // Send frames whose phase never comes
        $display("tb_tsu: %0d frames without a phase strobe", LATE_FRAMES);
        for (int i = 0; i < LATE_FRAMES; i++) send_frame(0, 1'b1, 1'b1, 1'b0);
        expect_counter("PHASE_LATE", OFS_PHASE_LATE, LATE_FRAMES);
        expect_counter("REC_DROP", OFS_REC_DROP, 0);
        expect_counter("SW_DROP", OFS_SW_DROP, 0);

        // Fill both FIFOs while engine 0 takes nothing
        $display("tb_tsu: %0d frames into full FIFOs", FULL_FRAMES);
        for (int i = 0; i < FULL_FRAMES; i++) send_frame(0, 1'b1, 1'b1, 1'b1);
        expect_counter("REC_DROP", OFS_REC_DROP, FULL_FRAMES - DEPTH);
        expect_counter("SW_DROP", OFS_SW_DROP, FULL_FRAMES - DEPTH);

        // Drain the record FIFO, then name an engine that does not exist
        rec_ready = '1;
        repeat (DEPTH + 4) @(negedge clk);
        if (rec_valid !== '0) begin
            errors++;
            $display("ERROR: record FIFO not empty after the engine took %0d records", DEPTH);
        end
        $display("tb_tsu: %0d frames for engine %0d", NO_ENGINE_FRAMES, `ATW_NUM_ENGINES);
        for (int i = 0; i < NO_ENGINE_FRAMES; i++) send_frame(`ATW_NUM_ENGINES, 1'b1, 1'b0, 1'b1);
        expect_counter("REC_DROP", OFS_REC_DROP, FULL_FRAMES - DEPTH + NO_ENGINE_FRAMES);

        // Clear one counter by a write
        reg_access(1'b1, OFS_REC_DROP, '0, unused);
        expect_counter("REC_DROP after the write", OFS_REC_DROP, 0);
        expect_counter("PHASE_LATE after the write", OFS_PHASE_LATE, LATE_FRAMES);
        expect_counter("SW_DROP after the write", OFS_SW_DROP, FULL_FRAMES - DEPTH);
        reg_access(1'b1, OFS_SW_DROP, '0, unused);
        expect_counter("SW_DROP after a write of 0", OFS_SW_DROP, 0);
        reg_access(1'b1, OFS_PHASE_LATE, 32'h0000_0001, unused);
        expect_counter("PHASE_LATE after a write of 1", OFS_PHASE_LATE, 0);

        $display("tb_tsu: %0d counter reads, %0d errors", checks, errors);
        if (errors == 0 && checks == 14) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
        end
        $finish;
    end

endmodule
