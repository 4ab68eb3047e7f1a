// TSU store and drop counter testbench

module tb_tsu;

    localparam ND = 2;
    localparam DEPTH = 4;
    localparam WATCHDOG = 100000;
    localparam FRAME_GAP = 24;
    localparam EOF_AT = 16;
    localparam [`ATW_PORT_W-1:0] PORT = 3'd3;
    localparam [15:0] WINDOW = `ATW_WIN_PORT0 + 16'(PORT) * `ATW_WIN_PORT_STRIDE + `ATW_PWIN_TSU;
    localparam [7:0] OFS_RX_LAT_1G = 8'h00;
    localparam [7:0] OFS_ASYMMETRY = 8'h10;
    localparam [7:0] OFS_SW_TS_TAG = 8'h20;
    localparam [7:0] OFS_SW_TS_FRAC = 8'h24;
    localparam [7:0] OFS_SW_TS_NS = 8'h28;
    localparam [7:0] OFS_SW_TS_SEC_LO = 8'h2C;
    localparam [7:0] OFS_SW_TS_SEC_HI = 8'h30;
    localparam [7:0] OFS_SW_TS_LEVEL = 8'h34;
    localparam [7:0] OFS_PHASE_LATE = 8'h40;
    localparam [7:0] OFS_REC_DROP = 8'h44;
    localparam [7:0] OFS_SW_DROP = 8'h48;

    // Frames of each step
    localparam LATE_FRAMES = 5;
    localparam FULL_FRAMES = 10;
    localparam NO_ENGINE_FRAMES = 3;
    localparam CONTENT_FRAMES = 3;
    localparam RESET_FRAMES = 2;
    localparam CUT_FRAMES = 3;

    // Ingress sof offsets against the egress sof, and domainNumber cycles
    // after the ingress sof, so every adder request meets the egress sums
    localparam OFFSET_FIRST = -14;
    localparam OFFSET_LAST = 8;
    localparam META_FIRST = 9;
    localparam META_LAST = 10;
    localparam PAIR_CASES = (OFFSET_LAST - OFFSET_FIRST + 1) * (META_LAST - META_FIRST + 1);
    localparam [31:0] RX_LATENCY = 32'd123_456_789;
    localparam [31:0] ASYMMETRY = -32'sd1_234_567;

    // Counter reads, then the store checks of each step in order
    localparam EXPECTED_CHECKS = 14 + (4 + 3 * CONTENT_FRAMES) + CONTENT_FRAMES + 2 + 1 + 1 + DEPTH
        + 3 * DEPTH + 1 + 4 + 5 + 6 + 4 * PAIR_CASES + 1 + 5;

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
    logic                         rx_sof = 1'b0;
    logic [`ATW_PHASE_W-1:0]      rx_phase = '0;
    logic                         rx_meta_valid = 1'b0;
    logic [3:0]                   rx_meta_type = '0;
    logic [`ATW_DOM_W-1:0]        rx_meta_dom = '0;
    logic                         tx_eof = 1'b0;
    logic                         tx_err = 1'b0;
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
    int records_taken = 0;

    // Expected store contents, filled from the stimulus
    typedef struct {
        logic [`ATW_HANDLE_W-1:0] handle;
        logic [15:0]              seq;
        logic [`ATW_TS_W-1:0]     ts_local;
        logic [`ATW_TS_W-1:0]     ts_dom;
    } entry_t;
    entry_t rec_expected[$];
    entry_t sw_expected[$];
    logic   check_records = 1'b0;
    logic   check_pairs = 1'b0;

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
        .rx_sof          (rx_sof),
        .rx_phase        (rx_phase),
        .rx_meta_valid   (rx_meta_valid),
        .rx_meta_type    (rx_meta_type),
        .rx_meta_dom     (rx_meta_dom),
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
        .tx_eof          (tx_eof),
        .tx_err          (tx_err),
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

    task automatic check(string name, logic [63:0] seen, logic [63:0] expected);
        checks++;
        if (seen !== expected) begin
            errors++;
            $display("ERROR: %s is %0h, expected %0h", name, seen, expected);
        end
    endtask

    // Add latency zero plus phase x 0.78125 ns to a clock value, as the specification states
    function automatic logic [`ATW_TS_W-1:0] egress_ts(logic [`ATW_TIME_W-1:0] clock,
                                                       logic [`ATW_PHASE_W-1:0] phase);
        logic [47:0] sec = clock[`ATW_TIME_SEC];
        longint unsigned sub = longint'(clock[`ATW_TIME_NS]) * 65536 + longint'(clock[31:16]);
        sub = sub + longint'(phase) * 51200;
        if (sub >= 64'd65536000000000) begin
            sub = sub - 64'd65536000000000;
            sec = sec + 1;
        end
        return {sec, 30'(sub / 65536), 16'(sub % 65536)};
    endfunction

    // Subtract latency, phase x 0.78125 ns and an interval from a clock value
    function automatic logic [`ATW_TS_W-1:0] ingress_ts(logic [`ATW_TIME_W-1:0] clock,
                                                        logic [`ATW_PHASE_W-1:0] phase,
                                                        longint interval);
        logic [47:0] sec = clock[`ATW_TIME_SEC];
        longint sub = longint'(clock[`ATW_TIME_NS]) * 65536 + longint'(clock[31:16]);
        sub = sub - longint'(RX_LATENCY) - longint'(phase) * 51200 - interval;
        if (sub < 0) begin
            sub = sub + 64'd65536000000000;
            sec = sec - 1;
        end else if (sub >= 64'd65536000000000) begin
            sub = sub - 64'd65536000000000;
            sec = sec + 1;
        end
        return {sec, 30'(sub / 65536), 16'(sub % 65536)};
    endfunction

    // Expected ingress results and the cycles that MAC RX and the checks use
    logic [`ATW_TS_W-1:0] rx_sof_expected;
    logic [`ATW_TS_W-1:0] rx_local_expected;
    logic [`ATW_TS_W-1:0] rx_dom_expected;
    logic [`ATW_TS_W-1:0] tx_dom_expected;
    int                   rx_sof_age = -1;
    int                   tx_sof_age = -1;
    int                   rx_results = 0;
    int                   tx_results = 0;

    // Take rx_sof_ts in the cycle MAC RX loads it, five cycles after the sof,
    // and the editor's domain time six cycles after the egress sof
    always @(posedge clk) begin
        if (rx_sof) rx_sof_age = 0;
        else if (rx_sof_age >= 0) rx_sof_age++;
        if (rx_sof_age == 5) begin
            checks++;
            if (rx_sof_ts !== rx_sof_expected) begin
                errors++;
                $display("ERROR: rx_sof_ts %0h five cycles after the ingress sof, expected %0h",
                         rx_sof_ts, rx_sof_expected);
            end
            rx_sof_age = -1;
        end
        if (tx_sof) tx_sof_age = 0;
        else if (tx_sof_age >= 0) tx_sof_age++;
        if (tx_sof_age == 6 && check_pairs) begin
            checks++;
            if (!tx_ts_valid || tx_ts_dom !== tx_dom_expected) begin
                errors++;
                $display("ERROR: egress domain time %0h valid %0b six cycles after sof, expected %0h",
                         tx_ts_dom, tx_ts_valid, tx_dom_expected);
            end
            tx_results++;
            tx_sof_age = -1;
        end
        if (rx_ts_valid && check_pairs) begin
            rx_results++;
            checks++;
            if (rx_ts_local !== rx_local_expected || rx_ts_dom !== rx_dom_expected) begin
                errors++;
                $display("ERROR: ingress local %0h dom %0h, expected %0h and %0h", rx_ts_local,
                         rx_ts_dom, rx_local_expected, rx_dom_expected);
            end
        end
    end

    // Start an ingress frame offset cycles after an egress frame that asks
    // for a record, and give its domainNumber meta cycles after its sof
    task automatic send_pair(int offset, int meta, logic sync, logic [`ATW_DOM_W-1:0] dom);
        logic [`ATW_TIME_W-1:0] rx_clock_local;
        logic [`ATW_TIME_W-1:0] rx_clock_dom;
        int first = (offset < 0) ? offset : 0;
        for (int t = first; t <= offset + meta || t <= EOF_AT; t++) begin
            @(negedge clk);
            tx_sof = 1'b0;
            tx_phase_valid = 1'b0;
            tx_eof = 1'b0;
            rx_sof = 1'b0;
            rx_meta_valid = 1'b0;
            if (t == 0) begin
                entry_t entry;
                tx_sof = 1'b1;
                tx_seq = tx_seq + 16'd1;
                tx_handle = `ATW_HANDLE_W'(1);
                tx_rec_req = 1'b1;
                tx_sw_req = 1'b0;
                tx_phase_valid = 1'b1;
                tx_phase = `ATW_PHASE_W'($urandom);
                entry.handle = tx_handle;
                entry.seq = tx_seq;
                entry.ts_local = egress_ts(local_time, tx_phase);
                entry.ts_dom = egress_ts(dom_time[0+:`ATW_TIME_W], tx_phase);
                tx_dom_expected = entry.ts_dom;
                rec_expected.push_back(entry);
            end
            if (t == EOF_AT) tx_eof = 1'b1;
            if (t == offset) begin
                rx_sof = 1'b1;
                rx_phase = `ATW_PHASE_W'($urandom);
                rx_clock_local = local_time;
                rx_clock_dom = dom_time[dom*`ATW_TIME_W+:`ATW_TIME_W];
                rx_sof_expected = ingress_ts(local_time, rx_phase, 0);
            end
            if (t == offset + meta) begin
                rx_meta_valid = 1'b1;
                rx_meta_type = sync ? `ATW_MSG_SYNC : `ATW_MSG_PDELAY_REQ;
                rx_meta_dom = dom;
                rx_local_expected = ingress_ts(rx_clock_local, rx_phase,
                                               sync ? longint'($signed(ASYMMETRY)) : 0);
                rx_dom_expected = ingress_ts(rx_clock_dom, rx_phase,
                                             sync ? longint'($signed(ASYMMETRY)) : 0);
            end
        end
        @(negedge clk);
        tx_eof = 1'b0;
        rx_sof = 1'b0;
        rx_meta_valid = 1'b0;
        repeat (FRAME_GAP) @(negedge clk);
    endtask

    // Send one PHY TX frame, with its phase strobe in the sof cycle or none,
    // and end it EOF_AT cycles after the sof, with err when bad_end is set
    task automatic send_frame(int engine, logic rec_req, logic sw_req, logic with_phase,
                              logic bad_end = 1'b0);
        entry_t entry;
        @(negedge clk);
        tx_sof         = 1'b1;
        tx_seq         = tx_seq + 16'd1;
        tx_handle      = `ATW_HANDLE_W'(engine);
        tx_rec_req     = rec_req;
        tx_sw_req      = sw_req;
        tx_phase_valid = with_phase;
        tx_phase       = `ATW_PHASE_W'($urandom);
        entry.handle   = tx_handle;
        entry.seq      = tx_seq;
        entry.ts_local = egress_ts(local_time, tx_phase);
        entry.ts_dom   = egress_ts(dom_time[0+:`ATW_TIME_W], tx_phase);
        if (with_phase && sw_req && sw_expected.size() < DEPTH) begin
            sw_expected.push_back(entry);
        end
        @(negedge clk);
        tx_sof         = 1'b0;
        tx_phase_valid = 1'b0;
        repeat (EOF_AT - 1) @(negedge clk);
        tx_eof = 1'b1;
        tx_err = bad_end;
        if (!bad_end && with_phase && rec_req && engine < `ATW_NUM_ENGINES
            && rec_expected.size() < DEPTH) begin
            rec_expected.push_back(entry);
        end
        @(negedge clk);
        tx_eof = 1'b0;
        tx_err = 1'b0;
        repeat (FRAME_GAP - EOF_AT) @(negedge clk);
    endtask

    // Compare every record an engine takes with the oldest expected one
    entry_t taken;
    always @(posedge clk) begin
        if (rst_n && check_records && (rec_valid & rec_ready) != '0) begin
            records_taken++;
            if (rec_expected.size() == 0) begin
                errors++;
                $display("ERROR: record %0h taken, none expected", rec_data[`ATW_R_SEQ]);
            end else begin
                taken = rec_expected.pop_front();
                checks++;
                if (rec_data[`ATW_R_HANDLE] !== taken.handle || rec_data[`ATW_R_SEQ] !== taken.seq
                    || rec_data[`ATW_R_TS_LOCAL] !== taken.ts_local
                    || rec_data[`ATW_R_TS_DOM] !== taken.ts_dom
                    || rec_data[`ATW_R_PORT_EPOCH] !== '0 || rec_data[`ATW_R_DOM_EPOCH] !== '0) begin
                    errors++;
                    $display("ERROR: record seq %0h local %0h dom %0h, expected seq %0h local %0h dom %0h",
                             rec_data[`ATW_R_SEQ], rec_data[`ATW_R_TS_LOCAL], rec_data[`ATW_R_TS_DOM],
                             taken.seq, taken.ts_local, taken.ts_dom);
                end
            end
        end
    end

    // Read one software timestamp in register order and compare it
    task automatic read_sw_entry(string name);
        logic [31:0] tag, frac, ns, sec_lo, sec_hi;
        entry_t entry;
        reg_access(1'b0, OFS_SW_TS_TAG, '0, tag);
        reg_access(1'b0, OFS_SW_TS_FRAC, '0, frac);
        reg_access(1'b0, OFS_SW_TS_NS, '0, ns);
        reg_access(1'b0, OFS_SW_TS_SEC_LO, '0, sec_lo);
        reg_access(1'b0, OFS_SW_TS_SEC_HI, '0, sec_hi);
        if (sw_expected.size() == 0) begin
            check({name, " tag of an empty store"}, 64'(tag[31]), 64'd0);
            return;
        end
        entry = sw_expected.pop_front();
        check({name, " tag"}, 64'(tag), 64'({1'b1, 15'd0, entry.seq}));
        check({name, " timestamp"}, {sec_hi[15:0], sec_lo, ns[29:0]},
              {entry.ts_local[`ATW_TS_SEC], entry.ts_local[`ATW_TS_NS]});
        check({name, " fraction"}, 64'(frac), 64'(entry.ts_local[`ATW_TS_FRAC]));
    endtask

    task automatic expect_level(string name, int expected);
        logic [31:0] value;
        reg_access(1'b0, OFS_SW_TS_LEVEL, '0, value);
        check(name, 64'(value), 64'(expected));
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

        check_records = 1'b1;

        // Take a few records while the engine is ready at random
        $display("tb_tsu: %0d frames taken at random", CONTENT_FRAMES);
        fork
            begin
                for (int i = 0; i < CONTENT_FRAMES; i++) send_frame(1, 1'b1, 1'b1, 1'b1);
            end
            begin
                repeat (CONTENT_FRAMES * (FRAME_GAP + 2) + 8) begin
                    @(negedge clk);
                    rec_ready = `ATW_NUM_ENGINES'($urandom_range(0, 1) << 1);
                end
            end
        join
        rec_ready = '1;
        repeat (4) @(negedge clk);
        rec_ready = '0;
        check("records left after random taking", 64'(rec_expected.size()), 64'd0);
        expect_level("SW_TS_LEVEL after random taking", CONTENT_FRAMES);
        for (int i = 0; i < CONTENT_FRAMES; i++) read_sw_entry("software timestamp");
        read_sw_entry("software timestamp of an empty store");
        expect_level("SW_TS_LEVEL after reading", 0);

        // Read the tag in the cycle after the push, before the head is fetched
        $display("tb_tsu: tag read right after the push");
        fork
            send_frame(1, 1'b0, 1'b1, 1'b1);
            begin
                logic [31:0] tag;
                entry_t entry;
                do @(negedge clk); while (!irq_event[`ATW_IRQ_SW_TS]);
                reg_valid = 1'b1;
                reg_addr  = WINDOW + 16'(OFS_SW_TS_TAG);
                @(negedge clk);
                reg_valid = 1'b0;
                tag = reg_rdata;
                entry = sw_expected.pop_front();
                check("tag read in the cycle after the push", 64'(tag), 64'({1'b1, 15'd0, entry.seq}));
            end
        join
        expect_level("SW_TS_LEVEL after the early read", 0);

        // Fill both stores while engine 0 takes nothing
        $display("tb_tsu: %0d frames into full stores", FULL_FRAMES);
        for (int i = 0; i < FULL_FRAMES; i++) send_frame(0, 1'b1, 1'b1, 1'b1);
        expect_counter("REC_DROP", OFS_REC_DROP, FULL_FRAMES - DEPTH);
        expect_counter("SW_DROP", OFS_SW_DROP, FULL_FRAMES - DEPTH);
        expect_level("SW_TS_LEVEL during overflow", DEPTH);

        // Drain the record store at one record a cycle
        records_taken = 0;
        rec_ready = '1;
        repeat (DEPTH) @(negedge clk);
        check("records taken in consecutive cycles", 64'(records_taken), 64'(DEPTH));
        repeat (4) @(negedge clk);
        if (rec_valid !== '0) begin
            errors++;
            $display("ERROR: record store not empty after the engine took %0d records", DEPTH);
        end
        for (int i = 0; i < DEPTH; i++) read_sw_entry("software timestamp after overflow");
        expect_level("SW_TS_LEVEL after draining", 0);

        // Clear both stores by a port reset
        $display("tb_tsu: port reset with %0d entries stored", RESET_FRAMES);
        rec_ready = '0;
        for (int i = 0; i < RESET_FRAMES; i++) send_frame(0, 1'b1, 1'b1, 1'b1);
        expect_level("SW_TS_LEVEL before the port reset", RESET_FRAMES);
        @(negedge clk);
        port_rst = 1'b1;
        @(negedge clk);
        port_rst = 1'b0;
        rec_expected.delete();
        sw_expected.delete();
        check("record valid after the port reset", 64'(rec_valid), 64'd0);
        expect_level("SW_TS_LEVEL after the port reset", 0);
        read_sw_entry("software timestamp after the port reset");

        // Take a record in the push cycle of another while a third waits
        $display("tb_tsu: record taken in the cycle of a push");
        rec_ready = '0;
        for (int i = 0; i < 2; i++) send_frame(0, 1'b1, 1'b0, 1'b1);
        records_taken = 0;
        fork
            send_frame(0, 1'b1, 1'b0, 1'b1);
            begin
                repeat (EOF_AT + 1) @(negedge clk);
                rec_ready = `ATW_NUM_ENGINES'(1);
                @(negedge clk);
                rec_ready = '0;
            end
        join
        check("records taken in the push cycle", 64'(records_taken), 64'd1);
        rec_ready = '1;
        repeat (6) @(negedge clk);
        check("records left after the push-cycle take", 64'(rec_expected.size()), 64'd0);

        // Take a record in the write cycle of another, when the store's RAM
        // port serves the write and the next head must wait
        $display("tb_tsu: record taken in the write cycle of another");
        rec_ready = '0;
        for (int i = 0; i < 2; i++) send_frame(0, 1'b1, 1'b0, 1'b1);
        records_taken = 0;
        fork
            send_frame(0, 1'b1, 1'b0, 1'b1);
            begin
                repeat (8) @(negedge clk);
                rec_ready = `ATW_NUM_ENGINES'(1);
                @(negedge clk);
                rec_ready = '0;
            end
        join
        check("records taken in the write cycle", 64'(records_taken), 64'd1);
        rec_ready = '1;
        repeat (6) @(negedge clk);
        check("records left after the write-cycle take", 64'(rec_expected.size()), 64'd0);

        // Cut frames by err after their records are written, then by a port
        // reset, while the engine is ready: no record and no drop count
        $display("tb_tsu: %0d frames cut by err and one by a port reset", CUT_FRAMES);
        rec_ready = '1;
        records_taken = 0;
        for (int i = 0; i < CUT_FRAMES; i++) send_frame(0, 1'b1, 1'b0, 1'b1, 1'b1);
        check("records taken from frames cut by err", 64'(records_taken), 64'd0);
        fork
            send_frame(0, 1'b1, 1'b0, 1'b1, 1'b1);
            begin
                repeat (10) @(negedge clk);
                port_rst = 1'b1;
                @(negedge clk);
                port_rst = 1'b0;
            end
        join
        check("records taken from a frame cut by a port reset", 64'(records_taken), 64'd0);
        expect_counter("REC_DROP after cut frames", OFS_REC_DROP, FULL_FRAMES - DEPTH);

        // Offer a record only after its frame's good eof
        fork
            send_frame(0, 1'b1, 1'b0, 1'b1);
            begin
                int first_valid = -1;
                for (int t = 0; t < FRAME_GAP; t++) begin
                    @(negedge clk);
                    if (rec_valid != '0 && first_valid < 0) first_valid = t;
                end
                check("cycle in which the record is first offered", 64'(first_valid), 64'(EOF_AT + 2));
            end
        join
        check("records taken from a good frame", 64'(records_taken), 64'd1);
        rec_ready = '0;

        // Meet every egress adder request with the ingress requests, the
        // ingress and egress sof in one cycle included
        $display("tb_tsu: %0d ingress frames against egress frames", PAIR_CASES);
        reg_access(1'b1, OFS_RX_LAT_1G, RX_LATENCY, unused);
        reg_access(1'b1, OFS_ASYMMETRY, ASYMMETRY, unused);
        rec_ready = '1;
        records_taken = 0;
        check_pairs = 1'b1;
        for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
            for (int meta = META_FIRST; meta <= META_LAST; meta++) begin
                send_pair(offset, meta, 1'((offset + meta) % 2), `ATW_DOM_W'((offset + 20) % ND));
            end
        end
        check_pairs = 1'b0;
        rec_ready = '0;
        check("ingress, egress and record results of the pairs",
              {16'(rx_results), 16'(tx_results), 32'(records_taken)},
              {16'(PAIR_CASES), 16'(PAIR_CASES), 32'(PAIR_CASES)});

        // Name an engine that does not exist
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

        $display("tb_tsu: %0d checks, %0d records taken, %0d errors", checks, records_taken, errors);
        if (errors == 0 && checks == EXPECTED_CHECKS) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
        end
        $finish;
    end

endmodule
