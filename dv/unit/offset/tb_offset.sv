// Offset sample arithmetic testbench

module tb_offset;

    localparam ROUNDS = 20000;
    localparam WATCHDOG = 200000;
    localparam longint NS_PER_SEC = 64'd1000000000;

    // One second in 2^-16 ns
    localparam logic signed [127:0] SECOND = 128'sd1000000000 <<< 16;

    logic clk = 1'b0;

    always #5 clk = ~clk;

    logic [`ATW_TS_W-1:0]   ingress = '0;
    logic [`ATW_WTS_W-1:0]  origin = '0;
    logic [`ATW_IVL_W-1:0]  correction = '0;
    logic [`ATW_TIME_W-1:0] offset;
    logic                   fit;

    int seed = 1;
    int checked = 0;
    int corners = 0;
    int errors = 0;

    atw_sync_offset dut (
        .clk       (clk),
        .ingress   (ingress),
        .origin    (origin),
        .correction(correction),
        .offset    (offset),
        .fit       (fit)
    );

    // Time in 2^-16 ns of a timestamp and of an origin
    function automatic logic signed [127:0] ingress_value(logic [`ATW_TS_W-1:0] value);
        return (128'(value[`ATW_TS_SEC]) * NS_PER_SEC + 128'(value[`ATW_TS_NS])) * 65536
               + 128'(value[`ATW_TS_FRAC]);
    endfunction

    function automatic logic signed [127:0] origin_value(logic [`ATW_WTS_W-1:0] value);
        return (128'(value[`ATW_WTS_SEC]) * NS_PER_SEC + 128'(value[`ATW_WTS_NS])) * 65536;
    endfunction

    // Split a signed time into seconds and a nanosecond part in [0, 10^9)
    function automatic logic [`ATW_TIME_W-1:0] split(logic signed [127:0] value);
        logic signed [127:0] sec;
        logic signed [127:0] rest;
        sec  = value / SECOND;
        rest = value - sec * SECOND;
        if (rest < 0) begin
            sec  = sec - 1;
            rest = rest + SECOND;
        end
        return {sec[47:0], 30'(rest >>> 16), rest[15:0], 16'd0};
    endfunction

    // Apply one sample and compare it after the two pipeline stages
    task automatic check(logic [`ATW_TS_W-1:0] in_ingress, logic [`ATW_WTS_W-1:0] in_origin,
                         logic signed [63:0] in_correction);
        logic [`ATW_TIME_W-1:0] expected;
        @(negedge clk);
        ingress    = in_ingress;
        origin     = in_origin;
        correction = in_correction;
        repeat (3) @(negedge clk);
        expected = split(ingress_value(in_ingress) - origin_value(in_origin) - 128'(in_correction));
        checked++;
        if (!fit) begin
            errors++;
            $display("ERROR: sample %0d not flagged as fit", checked);
        end else if (offset !== expected) begin
            errors++;
            if (errors <= 10) begin
                $display("ERROR: ingress %0d.%09d+%0d, origin %0d.%09d, correction %0d: offset %0d.%09d+%0d, expected %0d.%09d+%0d",
                         in_ingress[`ATW_TS_SEC], in_ingress[`ATW_TS_NS], in_ingress[`ATW_TS_FRAC],
                         in_origin[`ATW_WTS_SEC], in_origin[`ATW_WTS_NS], in_correction,
                         $signed(offset[`ATW_TIME_SEC]), offset[`ATW_TIME_NS], offset[31:16],
                         $signed(expected[`ATW_TIME_SEC]), expected[`ATW_TIME_NS], expected[31:16]);
            end
        end
    endtask

    function automatic logic [`ATW_TS_W-1:0] make_ingress(longint sec, longint ns, int frac);
        return {48'(sec), 30'(ns), 16'(frac)};
    endfunction

    function automatic logic [`ATW_WTS_W-1:0] make_origin(longint sec, longint ns);
        return {48'(sec), 32'(ns)};
    endfunction

    // Draw a correction within the 2^29 ns that the unit accepts
    function automatic logic signed [63:0] draw_correction();
        logic signed [63:0] value;
        case ($urandom % 3)
            0: value = 64'($urandom % 2000) * 65536 + 64'($urandom % 65536);
            1: value = 64'($urandom % (1 << 29)) * 65536 + 64'($urandom % 65536);
            default: value = 64'($urandom % 65536);
        endcase
        return ($urandom % 2) ? -value : value;
    endfunction

    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
    end

    initial begin
        longint base;
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("tb_offset: seed %0d, %0d random samples", seed, ROUNDS);

        // Bring the nanosecond difference to each side of -10^9, with and without a borrow
        $display("tb_offset: nanosecond wrap corners");
        base = 64'd1700000000;
        for (int step = -3; step <= 3; step++) begin
            for (int frac = 0; frac < 2; frac++) begin
                check(make_ingress(base, 0, frac), make_origin(base - 1, 999999999), 64'(step) * 65536 + 1);
                corners++;
            end
        end

        // Bring it to each side of 0 and 10^9
        for (int delta = -2; delta <= 2; delta++) begin
            check(make_ingress(base, 0, 0), make_origin(base, 0), 64'(delta) * 65536);
            check(make_ingress(base, 999999999, 0), make_origin(base, 0), 64'(delta) * 65536 - 65536);
            check(make_ingress(base, 0, 0), make_origin(base, 999999999), 64'(delta) * 65536 + 65536);
            corners += 3;
        end

        // Random samples around a large time base
        $display("tb_offset: random samples");
        for (int round = 0; round < ROUNDS; round++) begin
            longint sec;
            sec = 64'd1000 + 64'($urandom % 2000000000);
            check(make_ingress(sec + 64'($urandom % 3) - 1, $urandom % NS_PER_SEC, $urandom % 65536),
                  make_origin(sec, $urandom % NS_PER_SEC), draw_correction());
            if ((round + 1) % 5000 == 0) $display("tb_offset: %0d samples, %0d errors", round + 1, errors);
        end

        $display("tb_offset: %0d samples checked (%0d corners), %0d errors", checked, corners, errors);
        if (errors == 0 && checked == ROUNDS + corners) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
        end
        $finish;
    end

endmodule
