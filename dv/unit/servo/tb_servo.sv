// Servo unit testbench

`timescale 1ns / 1ps
`include "atw_defs.vh"

module tb_servo;

    localparam int ND = 4;
    localparam int INTERVAL = 9766;
    localparam int WATCHDOG = 16_000_000;
    localparam longint UNIT_SEC = 64'd4294967296000000000;
    localparam longint NS_UNITS = 64'd4294967296;
    localparam real TE_LIMIT_NS = 10.0;
    localparam int P_HOLD_RESET = 12000;
    localparam int HOLD_BOUND = 16;
    localparam logic [15:0] P_HOLD_ADDR = 16'h0900;

    // Register words
    localparam int R_CFG = 0;
    localparam int R_KP = 1;
    localparam int R_KI = 2;
    localparam int R_STEP_THR = 3;
    localparam int R_FREQ_CLAMP = 4;
    localparam int R_LOCK_THR = 5;
    localparam int R_GATE = 6;
    localparam int R_LIMITS = 7;
    localparam int R_STATUS = 8;
    localparam int R_FREQ_ADJ = 9;
    localparam int R_OFFSET_LO = 10;
    localparam int R_OFFSET_HI = 11;
    localparam int R_SAMPLES = 12;
    localparam int R_STALE = 13;
    localparam int R_REJECTED = 14;
    localparam int R_STEPS = 15;

    logic clk = 1'b0;
    logic rst_n = 1'b0;
    always #6.25 clk = ~clk;

    // DUT signals
    logic [ND-1:0]      dom_rst;
    logic [ND*4-1:0]    dom_epoch;
    logic               reg_valid;
    logic               reg_write;
    logic [15:0]        reg_addr;
    logic [31:0]        reg_wdata;
    logic [31:0]        reg_rdata;
    logic               reg_hit;
    logic [ND*4-1:0]    dom_step_epoch;
    logic               smp_valid;
    logic [119:0]       smp_data;
    logic               smp_ready;
    logic [ND-1:0]      sync_loss;
    logic               cmd_valid;
    logic [1:0]         cmd_dom;
    logic [1:0]         cmd_op;
    logic [109:0]       cmd_value;
    logic               mul_req_valid;
    logic               mul_req_ready;
    logic [47:0]        mul_req_a;
    logic [31:0]        mul_req_b;
    logic [7:0]         mul_req_tag;
    logic               mul_rsp_valid;
    logic [79:0]        mul_rsp_product;
    logic [7:0]         mul_rsp_tag;
    logic               mon_smp_valid;
    logic [1:0]         mon_smp_dom;
    logic [63:0]        mon_smp_offset;
    logic [ND*2-1:0]    state;
    logic [ND-1:0]      unusable;
    logic [`ATW_IRQ_W-1:0] irq_event;
    logic [ND-1:0]      sync_uncertain;

    atw_servo #(
        .NUM_DOMAINS(ND)
    ) dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .dom_rst        (dom_rst),
        .dom_epoch      (dom_epoch),
        .reg_valid      (reg_valid),
        .reg_write      (reg_write),
        .reg_addr       (reg_addr),
        .reg_wdata      (reg_wdata),
        .reg_rdata      (reg_rdata),
        .reg_hit        (reg_hit),
        .dom_step_epoch (dom_step_epoch),
        .smp_valid      (smp_valid),
        .smp_data       (smp_data),
        .smp_ready      (smp_ready),
        .sync_loss      (sync_loss),
        .sync_uncertain (sync_uncertain),
        .cmd_valid      (cmd_valid),
        .cmd_dom        (cmd_dom),
        .cmd_op         (cmd_op),
        .cmd_value      (cmd_value),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .mon_smp_valid  (mon_smp_valid),
        .mon_smp_dom    (mon_smp_dom),
        .mon_smp_offset (mon_smp_offset),
        .state          (state),
        .unusable       (unusable),
        .irq_event      (irq_event)
    );

    int unsigned seed;
    int errors = 0;
    longint cycle = 0;
    bit hold_delivery = 1'b0;
    bit delivering = 1'b0;

    task automatic fail(input string why);
        errors++;
        $display("ERROR at cycle %0d: %s", cycle, why);
        if (errors >= 10) begin
            $display("TEST FAILED: %s", why);
            $fatal(1, "too many errors");
        end
    endtask

    // Multiplier with random backpressure and a fixed latency of 4
    logic [79:0] mul_pipe_p [0:3];
    logic [7:0]  mul_pipe_t [0:3];
    logic [3:0]  mul_pipe_v;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            mul_pipe_v    <= '0;
            mul_req_ready <= 1'b0;
        end else begin
            mul_req_ready <= ($urandom_range(0, 3) != 0);
            mul_pipe_v[0] <= mul_req_valid && mul_req_ready;
            mul_pipe_p[0] <= 80'($signed(mul_req_a)) * 80'($signed(mul_req_b));
            mul_pipe_t[0] <= mul_req_tag;
            for (int k = 1; k < 4; k++) begin
                mul_pipe_v[k] <= mul_pipe_v[k-1];
                mul_pipe_p[k] <= mul_pipe_p[k-1];
                mul_pipe_t[k] <= mul_pipe_t[k-1];
            end
        end
    end
    assign mul_rsp_valid   = mul_pipe_v[3];
    assign mul_rsp_product = mul_pipe_p[3];
    assign mul_rsp_tag     = mul_pipe_t[3];

    // Domain clocks relative to the grandmaster, in 2^-32 ns
    logic signed [127:0] offset_units [ND];
    longint drift_units [ND];
    longint adjust_units [ND];
    logic [3:0] step_epoch [ND];
    logic [3:0] reset_epoch [ND];

    function automatic logic signed [127:0] from_clock(input logic [109:0] value);
        logic signed [127:0] sec;
        sec = 128'($signed(value[109:62]));
        return sec * UNIT_SEC + 128'(value[61:32]) * NS_UNITS + 128'(value[31:0]);
    endfunction

    function automatic logic [109:0] to_clock(input logic signed [127:0] value);
        logic signed [127:0] sec;
        logic signed [127:0] rest;
        sec = value / UNIT_SEC;
        if (value < 0 && sec * UNIT_SEC != value) sec = sec - 1;
        rest = value - sec * UNIT_SEC;
        return {sec[47:0], 30'(rest / NS_UNITS), rest[31:0]};
    endfunction

    function automatic real units_to_ns(input logic signed [127:0] value);
        return real'(value) / real'(NS_UNITS);
    endfunction

    // Clock commands collected for the model comparison
    typedef struct {
        int                 dom;
        int                 op;
        logic [109:0]       value;
        longint             at;
        bit                 hold;
    } command_t;
    command_t seen_cmds[$];

    always_ff @(posedge clk) begin
        cycle <= cycle + 1;
        if (cycle > WATCHDOG) begin
            $display("TEST FAILED: watchdog");
            $fatal(1, "watchdog");
        end
        for (int d = 0; d < ND; d++) begin
            offset_units[d] <= offset_units[d] + drift_units[d] + adjust_units[d];
        end
        if (rst_n && cmd_valid) begin
            command_t c;
            c.dom = cmd_dom;
            c.op = cmd_op;
            c.value = cmd_value;
            seen_cmds.push_back(c);
            if (cmd_op == `ATW_CLKOP_FREQ) begin
                adjust_units[cmd_dom] <= longint'($signed(cmd_value[31:0]));
            end else if (cmd_op == `ATW_CLKOP_STEP) begin
                offset_units[cmd_dom] <= offset_units[cmd_dom] + drift_units[cmd_dom] +
                                         adjust_units[cmd_dom] + from_clock(cmd_value);
                step_epoch[cmd_dom] <= step_epoch[cmd_dom] + 4'd1;
            end
        end
    end

    always_comb begin
        for (int d = 0; d < ND; d++) begin
            dom_step_epoch[d*4 +: 4] = step_epoch[d];
            dom_epoch[d*4 +: 4] = reset_epoch[d];
        end
    end

    // Reference model of the loop, double precision
    typedef struct {
        int      st;
        int      count;
        int      ptr;
        int      median;
        logic [109:0] full [5];
        real     e [5];
        real     integral;
        int      adjust;
        int      lock_run;
        int      reject_run;
        bit      unusable;
        int      window;
        real     kp;
        real     ki;
        real     step_thr;
        real     clamp;
        real     lock_thr;
        real     gate;
        int      lock_count;
        int      reject_limit;
        int      samples;
        int      stale;
        int      rejected;
        int      steps;
        longint  last_e;
        bit      hold_armed;
        bit      pi_waiting;
        longint  pi_cycle;
        int      hold_length;
        int      holds;
    } model_t;
    model_t m [ND];
    command_t expect_cmds[$];

    function automatic real floor_e(input logic signed [127:0] value);
        logic signed [127:0] q;
        q = value >>> 16;
        if (q > 128'sh7FFF_FFFF_FFFF_FFFF) q = 128'sh7FFF_FFFF_FFFF_FFFF;
        if (q < -128'sh8000_0000_0000_0000) q = -128'sh8000_0000_0000_0000;
        return real'(q);
    endfunction

    function automatic real clampr(input real v, input real limit);
        if (v > limit) return limit;
        if (v < -limit) return -limit;
        return v;
    endfunction

    function automatic void model_empty(int d);
        m[d].count = 0;
        m[d].ptr = 0;
    endfunction

    // Process one delivered sample, return 1 when a command is expected
    function automatic void model_sample(int d, logic [109:0] offset, logic [3:0] s_epoch,
                                         logic [3:0] r_epoch);
        real e;
        real med;
        logic [109:0] med_full;
        logic signed [47:0] sec;
        bit big;
        int order [5];
        m[d].samples++;
        if (s_epoch != step_epoch[d] || r_epoch != reset_epoch[d] || dom_rst[d]) begin
            m[d].stale++;
            return;
        end
        if (m[d].st == `ATW_SERVO_FREE) return;
        if (m[d].st == `ATW_SERVO_HOLDOVER) begin
            if (sync_loss[d]) return;
            m[d].st = `ATW_SERVO_ACQUIRE;
        end
        e = floor_e(from_clock(offset));

        // Gate
        if (m[d].st == `ATW_SERVO_LOCKED && m[d].gate != 0 && m[d].count > 0 &&
            ((e - m[d].e[m[d].median]) > m[d].gate * 65536.0 ||
             (m[d].e[m[d].median] - e) > m[d].gate * 65536.0)) begin
            m[d].rejected++;
            m[d].reject_run++;
            if (m[d].reject_limit != 0 && m[d].reject_run >= m[d].reject_limit) begin
                m[d].reject_run = 0;
                m[d].unusable = 1;
                model_empty(d);
                m[d].lock_run = 0;
                m[d].st = `ATW_SERVO_ACQUIRE;
            end
            return;
        end

        // Window and median by sorting slot order
        m[d].reject_run = 0;
        m[d].unusable = 0;
        m[d].full[m[d].ptr] = offset;
        m[d].e[m[d].ptr] = e;
        m[d].last_e = longint'(e);
        m[d].ptr = (m[d].ptr + 1 >= m[d].window) ? 0 : m[d].ptr + 1;
        if (m[d].count < m[d].window) m[d].count++;
        for (int i = 0; i < m[d].count; i++) order[i] = i;
        for (int i = 1; i < m[d].count; i++) begin
            for (int j = i; j > 0 && m[d].e[order[j]] < m[d].e[order[j-1]]; j--) begin
                int t = order[j];
                order[j] = order[j-1];
                order[j-1] = t;
            end
        end
        m[d].median = order[(m[d].count - 1) / 2];
        med = m[d].e[m[d].median];
        med_full = m[d].full[m[d].median];
        sec = med_full[109:62];
        big = (sec != 0 && sec != -1) || med > m[d].step_thr * 65536.0 ||
              -med > m[d].step_thr * 65536.0;

        if (big && m[d].st == `ATW_SERVO_ACQUIRE) begin
            command_t c;
            c.dom = d;
            c.op = `ATW_CLKOP_STEP;
            c.value = to_clock(-from_clock(med_full));
            expect_cmds.push_back(c);
            m[d].steps++;
            model_empty(d);
            m[d].lock_run = 0;
            return;
        end
        if (big) begin
            m[d].lock_run = 0;
            m[d].reject_run = 0;
            m[d].unusable = 1;
            m[d].st = `ATW_SERVO_ACQUIRE;
            return;
        end

        begin
            real e48;
            real prop;
            real out;
            command_t c;
            e48 = clampr(med, 140737488355328.0);
            if (e48 > 140737488355327.0) e48 = 140737488355327.0;
            prop = m[d].kp * e48;
            m[d].integral = clampr(m[d].integral - m[d].ki * e48, m[d].clamp * 65536.0);
            out = clampr($floor((m[d].integral - prop) / 65536.0), m[d].clamp);
            m[d].adjust = int'(out);
            c.dom = d;
            c.op = `ATW_CLKOP_FREQ;
            c.value = 110'($signed(m[d].adjust));
            expect_cmds.push_back(c);
            m[d].hold_armed = (p_hold != 0);
            m[d].hold_length = p_hold;
            m[d].pi_waiting = 1'b1;
            if (med < m[d].lock_thr * 65536.0 && -med < m[d].lock_thr * 65536.0) begin
                m[d].lock_run++;
                if (m[d].st == `ATW_SERVO_ACQUIRE && m[d].lock_run >= m[d].lock_count)
                    m[d].st = `ATW_SERVO_LOCKED;
            end else begin
                m[d].lock_run = 0;
            end
        end
    endfunction

    function automatic void model_reset(int d);
        m[d].st = `ATW_SERVO_FREE;
        model_empty(d);
        m[d].integral = 0;
        m[d].adjust = 0;
        m[d].lock_run = 0;
        m[d].reject_run = 0;
        m[d].unusable = 0;
        m[d].hold_armed = 1'b0;
        m[d].pi_waiting = 1'b0;
    endfunction

    // Expect the integral-only FREQ once P_HOLD has run out
    int p_hold = P_HOLD_RESET;
    always @(posedge clk) begin
        if (rst_n) begin
            if (cmd_valid && cmd_op == `ATW_CLKOP_FREQ && m[cmd_dom].pi_waiting) begin
                m[cmd_dom].pi_waiting = 1'b0;
                m[cmd_dom].pi_cycle = cycle;
            end
            for (int d = 0; d < ND; d++) begin
                if (m[d].hold_armed && !m[d].pi_waiting &&
                    cycle >= m[d].pi_cycle + longint'(m[d].hold_length) + 2) begin
                    command_t c;
                    m[d].hold_armed = 1'b0;
                    m[d].adjust = int'(clampr($floor(m[d].integral / 65536.0), m[d].clamp));
                    m[d].holds++;
                    c.dom = d;
                    c.op = `ATW_CLKOP_FREQ;
                    c.value = 110'($signed(m[d].adjust));
                    c.at = cycle;
                    c.hold = 1'b1;
                    expect_cmds.push_back(c);
                end
            end
        end
    end

    // Register access, one request and a response one cycle later
    task automatic reg_access(input bit write, input int d, input int word, input logic [31:0] wdata,
                              output logic [31:0] rdata);
        @(negedge clk);
        reg_valid = 1'b1;
        reg_write = write;
        reg_addr = (word < 0) ? P_HOLD_ADDR : 16'h0800 + 16'(d * 64 + word * 4);
        reg_wdata = wdata;
        @(negedge clk);
        reg_valid = 1'b0;
        reg_write = 1'b0;
        if (!reg_hit) fail($sformatf("no hit at 0x%04x", reg_addr));
        rdata = reg_rdata;
    endtask

    task automatic reg_write_word(input int d, input int word, input logic [31:0] value);
        logic [31:0] unused;
        reg_access(1'b1, d, word, value, unused);
    endtask

    task automatic reg_read_word(input int d, input int word, output logic [31:0] value);
        reg_access(1'b0, d, word, 32'd0, value);
    endtask

    // Writing SERVO_CFG empties the window, so no sample may be in flight
    task automatic configure(int d, int window, int gate, int reject_limit);
        bit held;
        held = hold_delivery;
        hold_delivery = 1'b1;
        wait (!delivering);
        reg_write_word(d, R_CFG, 32'h1 | (window << 8));
        model_empty(d);
        hold_delivery = held;
        reg_write_word(d, R_GATE, gate);
        reg_write_word(d, R_LIMITS, (reject_limit << 16) | 8);
        m[d].window = window;
        m[d].gate = gate;
        m[d].reject_limit = reject_limit;
    endtask

    // Sample capture and delivery
    typedef struct {
        int           dom;
        longint       due;
        logic [109:0] offset;
        logic [3:0]   s_epoch;
        logic [3:0]   r_epoch;
    } sample_t;
    sample_t pending[$];
    longint next_capture [ND];
    bit capture_on [ND];
    real noise_ns = 1.0;
    real spike_ns [ND];
    real worst_te [ND];
    bit measuring [ND];
    int intervals [ND];
    bit trace = $test$plusargs("TRACE");
    int drop_count [ND];

    always @(posedge clk) begin
        if (rst_n) begin
            for (int d = 0; d < ND; d++) begin
                if (capture_on[d] && cycle >= next_capture[d] && drop_count[d] > 0) begin
                    real te;
                    drop_count[d]--;
                    next_capture[d] = cycle + INTERVAL - 20 + $urandom_range(0, 40);
                    intervals[d]++;
                    te = units_to_ns(offset_units[d]);
                    if (measuring[d] && (te > worst_te[d] || -te > worst_te[d])) worst_te[d] = te < 0 ? -te : te;
                end else if (capture_on[d] && cycle >= next_capture[d]) begin
                    sample_t s;
                    logic signed [127:0] noisy;
                    real te;
                    noisy = offset_units[d] +
                            128'($signed(longint'(real'(int'($urandom_range(0, 2000)) - 1000) * noise_ns * 4294967.296))) +
                            128'($signed(longint'(spike_ns[d] * 4294967296.0)));
                    spike_ns[d] = 0.0;
                    s.dom = d;
                    s.due = cycle + 300 + $urandom_range(0, 1500);
                    s.offset = to_clock(noisy);
                    s.s_epoch = step_epoch[d];
                    s.r_epoch = reset_epoch[d];
                    pending.push_back(s);
                    next_capture[d] = cycle + INTERVAL - 20 + $urandom_range(0, 40);
                    intervals[d]++;
                    te = units_to_ns(offset_units[d]);
                    if (trace) $display("trace domain %0d interval %0d state %0d te %0.2f adjust %0d",
                                        d, intervals[d], state[d*2 +: 2], te, adjust_units[d]);
                    if (measuring[d] && (te > worst_te[d] || -te > worst_te[d])) worst_te[d] = te < 0 ? -te : te;
                end
            end
        end
    end

    // Count the PTSF interrupts
    int unusable_irqs = 0;
    int uncertain_irqs = 0;
    always @(posedge clk) begin
        if (rst_n && irq_event[`ATW_IRQ_UNUSABLE]) unusable_irqs++;
        if (rst_n && irq_event[`ATW_IRQ_UNCERTAIN]) uncertain_irqs++;
    end

    // Follow domain 3 with the reference servo of the verification library
    atw_ref_pkg::atw_servo_model ref_servo;
    bit shadow_on = 1'b0;

    task automatic shadow_sample(logic [109:0] offset);
        atw_ref_pkg::atw_servo_result_e result;
        result = ref_servo.sample(atw_ref_pkg::atw_offset_t'(offset));
        if (result == atw_ref_pkg::ATW_SERVO_ADJUSTED && ref_servo.adjust != longint'(m[3].adjust))
            fail($sformatf("domain 3 adjust %0d in the testbench model, %0d in the reference",
                           m[3].adjust, ref_servo.adjust));
        if (int'(ref_servo.state) != m[3].st)
            fail($sformatf("domain 3 state %0d in the testbench model, %0d in the reference",
                           m[3].st, ref_servo.state));
    endtask

    // Deliver samples in order and check each result against the model
    int checked_cmds = 0;
    int checked_holds = 0;
    initial begin
        smp_valid = 1'b0;
        smp_data = '0;
        forever begin
            @(negedge clk);
            if (!hold_delivery && pending.size() > 0 && pending[0].due <= cycle && rst_n) begin
                sample_t s;
                delivering = 1'b1;
                s = pending.pop_front();
                smp_data = {s.r_epoch, 2'(s.dom), s.s_epoch, s.offset};
                smp_valid = 1'b1;
                do @(posedge clk); while (!smp_ready);
                model_sample(s.dom, s.offset, s.s_epoch, s.r_epoch);
                if (shadow_on && s.dom == 3 && s.s_epoch == step_epoch[3] &&
                    s.r_epoch == reset_epoch[3] && !dom_rst[3])
                    shadow_sample(s.offset);
                @(negedge clk);
                smp_valid = 1'b0;
                do @(negedge clk); while (!smp_ready);
                repeat (2) @(negedge clk);
                compare_cmds();
                if (state[s.dom*2 +: 2] != 2'(m[s.dom].st))
                    fail($sformatf("domain %0d state %0d, model %0d", s.dom, state[s.dom*2 +: 2], m[s.dom].st));
                if (unusable[s.dom] != m[s.dom].unusable)
                    fail($sformatf("domain %0d unusable %0d, model %0d", s.dom, unusable[s.dom], m[s.dom].unusable));
                delivering = 1'b0;
            end
        end
    end

    // Match commands in order within each domain. A hold command may be
    // seen a few cycles either side of the model, so it is left for the
    // next comparison while it is that close.
    task automatic compare_cmds();
        command_t seen_left[$];
        command_t expect_left[$];
        for (int d = 0; d < ND; d++) begin
            command_t got_dom[$];
            command_t want_dom[$];
            got_dom = seen_cmds.find() with (item.dom == d);
            want_dom = expect_cmds.find() with (item.dom == d);
            while (got_dom.size() > 0 && want_dom.size() > 0) begin
                command_t got;
                command_t want;
                got = got_dom.pop_front();
                want = want_dom.pop_front();
                if (got.op != want.op || got.value != want.value)
                    fail($sformatf("command dom %0d op %0d value %0h, model op %0d value %0h",
                                   d, got.op, got.value, want.op, want.value));
                if (want.hold) checked_holds++;
                checked_cmds++;
            end
            foreach (want_dom[i]) begin
                if (want_dom[i].hold && cycle < want_dom[i].at + HOLD_BOUND) expect_left.push_back(want_dom[i]);
                else fail($sformatf("missing command op %0d for domain %0d", want_dom[i].op, d));
            end
            foreach (got_dom[i]) begin
                if (got_dom[i].op == `ATW_CLKOP_FREQ && m[d].hold_armed && !m[d].pi_waiting &&
                    cycle + HOLD_BOUND >= m[d].pi_cycle + longint'(m[d].hold_length))
                    seen_left.push_back(got_dom[i]);
                else
                    fail($sformatf("unexpected command op %0d for domain %0d value %0h",
                                   got_dom[i].op, d, got_dom[i].value));
            end
        end
        seen_cmds = seen_left;
        expect_cmds = expect_left;
    endtask

    // Wait until every domain in the mask is locked
    task automatic wait_locked(input int mask, input int max_intervals, input string what);
        longint start = cycle;
        while (cycle - start < longint'(max_intervals) * INTERVAL) begin
            bit all = 1'b1;
            for (int d = 0; d < ND; d++)
                if (mask[d] && state[d*2 +: 2] != `ATW_SERVO_LOCKED) all = 1'b0;
            if (all) begin
                $display("%s: locked after %0d intervals", what, (cycle - start) / INTERVAL);
                return;
            end
            @(negedge clk);
        end
        fail($sformatf("%s: not locked within %0d intervals", what, max_intervals));
    endtask

    task automatic run_intervals(input int count);
        repeat (count * INTERVAL) @(negedge clk);
    endtask

    task automatic check_te(input int d, input string what);
        $display("%s: domain %0d max|TE| %0.2f ns", what, d, worst_te[d]);
        if (worst_te[d] > TE_LIMIT_NS)
            fail($sformatf("%s: domain %0d max|TE| %0.2f ns above %0.1f ns", what, d, worst_te[d], TE_LIMIT_NS));
    endtask

    task automatic check_counters(input int d);
        logic [31:0] value;
        logic [31:0] high;
        reg_read_word(d, R_SAMPLES, value);
        if (value != m[d].samples) fail($sformatf("domain %0d SAMPLES %0d, model %0d", d, value, m[d].samples));
        reg_read_word(d, R_STALE, value);
        if (value != m[d].stale) fail($sformatf("domain %0d STALE_DROP %0d, model %0d", d, value, m[d].stale));
        reg_read_word(d, R_REJECTED, value);
        if (value != m[d].rejected) fail($sformatf("domain %0d REJECTED %0d, model %0d", d, value, m[d].rejected));
        reg_read_word(d, R_STEPS, value);
        if (value != m[d].steps) fail($sformatf("domain %0d STEPS %0d, model %0d", d, value, m[d].steps));
        reg_read_word(d, R_FREQ_ADJ, value);
        if ($signed(value) != m[d].adjust) fail($sformatf("domain %0d FREQ_ADJ %0d, model %0d", d, $signed(value), m[d].adjust));
        reg_read_word(d, R_OFFSET_LO, value);
        reg_read_word(d, R_OFFSET_HI, high);
        if ({high, value} != 64'(m[d].last_e))
            fail($sformatf("domain %0d LAST_OFFSET %0h, model %0h", d, {high, value}, m[d].last_e));
        $display("domain %0d: %0d samples, %0d stale, %0d rejected, %0d steps", d,
                 m[d].samples, m[d].stale, m[d].rejected, m[d].steps);
    endtask

    // Drop one, two or three Sync samples in a row, nine times, and check
    // FREQ_ADJ against the reference servo before and after P_HOLD
    task automatic lost_samples(input bit expect_hold);
        logic [31:0] value;
        worst_te[3] = 0.0;
        measuring[3] = 1'b1;
        for (int round = 0; round < 9; round++) begin
            int lost;
            longint pi_at;
            bit held;
            lost = 1 + round % 3;
            wait (m[3].pi_waiting);
            wait (!m[3].pi_waiting);
            pi_at = m[3].pi_cycle;
            drop_count[3] = lost;
            if (m[3].st != `ATW_SERVO_LOCKED) fail($sformatf("domain 3 state %0d before round %0d", m[3].st, round));

            // Check the PI adjust before P_HOLD
            while (cycle < pi_at + 6000) @(negedge clk);
            reg_read_word(3, R_FREQ_ADJ, value);
            if ($signed(value) != ref_servo.adjust)
                fail($sformatf("round %0d: FREQ_ADJ %0d before P_HOLD, reference %0d", round, $signed(value), ref_servo.adjust));

            // Check the integral-only adjust after P_HOLD
            while (cycle < pi_at + P_HOLD_RESET + 2 + HOLD_BOUND) @(negedge clk);
            held = ref_servo.hold_expired();
            if (held != expect_hold) fail($sformatf("round %0d: reference hold %0d, expected %0d", round, held, expect_hold));
            reg_read_word(3, R_FREQ_ADJ, value);
            if ($signed(value) != ref_servo.adjust)
                fail($sformatf("round %0d: FREQ_ADJ %0d after P_HOLD, reference %0d", round, $signed(value), ref_servo.adjust));
            if (adjust_units[3] != ref_servo.adjust)
                fail($sformatf("round %0d: clock adjust %0d after P_HOLD, reference %0d", round, adjust_units[3], ref_servo.adjust));

            // Keep the same adjust through a second lost interval
            if (lost > 1) begin
                while (cycle < pi_at + 2 * INTERVAL + 1000) @(negedge clk);
                reg_read_word(3, R_FREQ_ADJ, value);
                if ($signed(value) != ref_servo.adjust)
                    fail($sformatf("round %0d: FREQ_ADJ %0d in the second lost interval, reference %0d",
                                   round, $signed(value), ref_servo.adjust));
            end
            $display("round %0d: %0d lost, FREQ_ADJ %0d after P_HOLD", round, lost, $signed(value));
            run_intervals(lost + 2);
        end
        measuring[3] = 1'b0;
    endtask

    function automatic longint ppm_units(input real ppm);
        return longint'(ppm * 1.0e-6 * 12.5 * 4294967296.0);
    endfunction

    initial begin
        logic [31:0] value;
        int holdover_steps;
        longint holdover_adjust;
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("servo unit test, seed %0d", seed);

        reg_valid = 1'b0;
        reg_write = 1'b0;
        reg_addr = '0;
        reg_wdata = '0;
        sync_loss = '0;
        sync_uncertain = '0;
        dom_rst = 4'b1000;
        for (int d = 0; d < ND; d++) begin
            step_epoch[d] = 4'd0;
            reset_epoch[d] = 4'd0;
            adjust_units[d] = 0;
            capture_on[d] = 1'b0;
            spike_ns[d] = 0.0;
            next_capture[d] = 100 + d * 2000;
            worst_te[d] = 0.0;
            measuring[d] = 1'b0;
            intervals[d] = 0;
            model_reset(d);
            m[d].window = 1;
            m[d].kp = 196608.0;
            m[d].ki = 32768.0;
            m[d].step_thr = 1000.0;
            m[d].clamp = 16777216.0;
            m[d].lock_thr = 50.0;
            m[d].gate = 0.0;
            m[d].lock_count = 8;
            m[d].reject_limit = 8;
            m[d].samples = 0;
            m[d].stale = 0;
            m[d].rejected = 0;
            m[d].steps = 0;
            m[d].last_e = 0;
        end

        // Domain 0 at 0 s against a grandmaster on the PTP timescale
        offset_units[0] = -128'sd1700000000 * UNIT_SEC - 128'sd123456789 * NS_UNITS;
        drift_units[0] = ppm_units(100.0);
        // Domain 1 close, slow oscillator, window 3 with a gate
        offset_units[1] = 128'sd300 * NS_UNITS;
        drift_units[1] = ppm_units(-100.0);
        // Domain 2 tens of microseconds off
        offset_units[2] = 128'sd50000 * NS_UNITS;
        drift_units[2] = ppm_units(60.0);
        // Domain 3 held in reset
        offset_units[3] = 128'sd7 * UNIT_SEC;
        drift_units[3] = ppm_units(-30.0);

        repeat (5) @(negedge clk);
        rst_n = 1'b1;
        repeat (3) @(negedge clk);
        for (int d = 0; d < 3; d++) m[d].st = `ATW_SERVO_ACQUIRE;

        // Check reset values
        reg_read_word(0, R_KP, value);
        if (value != 32'h30000) fail($sformatf("KP reset %0h", value));
        reg_access(1'b0, 0, -1, 32'd0, value);
        if (value != P_HOLD_RESET) fail($sformatf("P_HOLD reset %0d", value));
        reg_read_word(0, R_STATUS, value);
        if (value[1:0] != `ATW_SERVO_ACQUIRE) fail($sformatf("STATUS reset %0h", value));
        reg_read_word(3, R_STATUS, value);
        if (value[1:0] != `ATW_SERVO_FREE) fail($sformatf("domain 3 STATUS %0h", value));

        configure(1, 3, 100, 4);
        for (int d = 0; d < ND; d++) capture_on[d] = 1'b1;

        $display("phase 1: acquire from reset");
        wait_locked(4'b0111, 60, "phase 1");
        if (m[0].steps != 1) fail($sformatf("domain 0 took %0d steps, expected 1", m[0].steps));
        if (m[2].steps != 1) fail($sformatf("domain 2 took %0d steps, expected 1", m[2].steps));
        run_intervals(10);
        for (int d = 0; d < 3; d++) measuring[d] = 1'b1;
        run_intervals(40);
        for (int d = 0; d < 3; d++) check_te(d, "phase 1");

        $display("phase 2: holdover on domain 2");
        sync_loss[2] = 1'b1;
        capture_on[2] = 1'b0;
        measuring[2] = 1'b0;
        @(negedge clk);
        @(negedge clk);
        m[2].st = `ATW_SERVO_HOLDOVER;
        m[2].hold_armed = 1'b0;
        model_empty(2);
        m[2].lock_run = 0;
        m[2].reject_run = 0;
        if (state[5:4] != `ATW_SERVO_HOLDOVER) fail("domain 2 not in holdover");
        reg_read_word(2, R_STATUS, value);
        if (value[1:0] != `ATW_SERVO_HOLDOVER || !value[4])
            fail($sformatf("domain 2 STATUS %0h in holdover, expected state 3 and PTSF-lossSync", value));
        holdover_steps = m[2].steps;
        holdover_adjust = adjust_units[2];
        run_intervals(20);
        if (adjust_units[2] != holdover_adjust) fail("frequency changed in holdover");
        $display("phase 2: drift over 20 intervals of holdover %0.2f ns", units_to_ns(offset_units[2]));
        if (units_to_ns(offset_units[2]) > 30.0 || units_to_ns(offset_units[2]) < -30.0)
            fail("holdover kept too little of the frequency");
        sync_loss[2] = 1'b0;
        capture_on[2] = 1'b1;
        next_capture[2] = cycle + 10;
        wait_locked(4'b0100, 30, "phase 2");
        if (m[2].steps != holdover_steps) fail("domain 2 stepped on return from holdover");
        reg_read_word(2, R_STATUS, value);
        if (value[4]) fail("PTSF-lossSync still shown after the return");

        $display("phase 3: grandmaster frequency step on gated domain 1");
        configure(1, 3, 8, 4);
        reg_write_word(1, R_LOCK_THR, 5);
        m[1].lock_thr = 5.0;
        run_intervals(6);
        drift_units[1] = drift_units[1] - ppm_units(90.0);
        measuring[1] = 1'b0;
        begin
            longint start;
            bit seen_unusable;
            start = cycle;
            seen_unusable = 1'b0;
            while (cycle - start < 40 * INTERVAL) begin
                @(negedge clk);
                if (unusable[1] && !seen_unusable) begin
                    seen_unusable = 1'b1;
                    $display("phase 3: unusable after %0d intervals", (cycle - start) / INTERVAL);
                end
                if (seen_unusable && state[3:2] == `ATW_SERVO_LOCKED) begin
                    $display("phase 3: locked again after %0d intervals", (cycle - start) / INTERVAL);
                    break;
                end
            end
            if (!seen_unusable) fail("domain 1 never raised unusable");
            if (m[1].rejected == 0) fail("domain 1 rejected nothing");
        end
        wait_locked(4'b0010, 60, "phase 3");
        run_intervals(10);
        worst_te[1] = 0.0;
        measuring[1] = 1'b1;
        run_intervals(30);
        check_te(1, "phase 3");
        if (unusable_irqs == 0) fail("no PTSF-unusable interrupt in phase 3");

        $display("phase 3b: grandmaster step of +90 ppm on domain 2, window 5 and gate");
        configure(2, 5, 8, 4);
        reg_write_word(2, R_LOCK_THR, 5);
        m[2].lock_thr = 5.0;
        if (!$test$plusargs("FULL_GAIN")) begin
            reg_write_word(2, R_KP, 32'h18000);
            m[2].kp = 98304.0;
            reg_write_word(2, R_KI, 32'h4000);
            m[2].ki = 16384.0;
        end
        wait_locked(4'b0100, 60, "phase 3b settle");
        run_intervals(6);
        begin
            int rejected_before;
            int irqs_before;
            bit seen_unusable;
            longint start;
            rejected_before = m[2].rejected;
            irqs_before = unusable_irqs;
            seen_unusable = 1'b0;
            drift_units[2] = drift_units[2] + ppm_units(90.0);
            measuring[2] = 1'b0;
            start = cycle;
            while (cycle - start < 400 * INTERVAL) begin
                @(negedge clk);
                if (unusable[2]) seen_unusable = 1'b1;
                if (seen_unusable && state[5:4] == `ATW_SERVO_LOCKED) break;
            end
            if (!seen_unusable) fail("domain 2 never raised unusable after +90 ppm");
            if (m[2].rejected == rejected_before) fail("domain 2 rejected nothing after +90 ppm");
            if (unusable_irqs == irqs_before) fail("no PTSF-unusable interrupt after +90 ppm");
            $display("phase 3b: %0d samples rejected, locked again after %0d intervals",
                     m[2].rejected - rejected_before, (cycle - start) / INTERVAL);
        end
        wait_locked(4'b0100, 10, "phase 3b");
        run_intervals(10);
        worst_te[2] = 0.0;
        measuring[2] = 1'b1;
        run_intervals(30);
        check_te(2, "phase 3b");

        $display("phase 3c: abnormal timestamp on locked domain 0");
        begin
            int steps_before;
            bit seen_unusable;
            longint start;
            steps_before = m[0].steps;
            measuring[0] = 1'b0;
            spike_ns[0] = 5000.0;
            seen_unusable = 1'b0;
            start = cycle;
            while (cycle - start < 4 * INTERVAL) begin
                @(negedge clk);
                if (unusable[0]) seen_unusable = 1'b1;
            end
            if (!seen_unusable) fail("a 5 us outlier while locked did not raise PTSF-unusable");
            wait_locked(4'b0001, 30, "phase 3c");
            if (m[0].steps != steps_before) fail("domain 0 stepped for one abnormal sample");
        end

        $display("phase 3d: synchronizationUncertain from the BMCA");
        begin
            int irqs_before;
            irqs_before = uncertain_irqs;
            sync_uncertain[1] = 1'b1;
            repeat (4) @(negedge clk);
            reg_read_word(1, R_STATUS, value);
            if (!value[6]) fail($sformatf("domain 1 STATUS %0h without PTSF-syncUncertain", value));
            reg_read_word(0, R_STATUS, value);
            if (value[6]) fail("PTSF-syncUncertain shown on domain 0");
            if (uncertain_irqs != irqs_before + 1)
                fail($sformatf("%0d PTSF-syncUncertain interrupts, expected 1", uncertain_irqs - irqs_before));
            sync_uncertain[1] = 1'b0;
            repeat (4) @(negedge clk);
            reg_read_word(1, R_STATUS, value);
            if (value[6]) fail("PTSF-syncUncertain still shown after it cleared");
        end

        $display("phase 4: outside step while a sample is in flight on domain 0");
        wait (pending.size() > 0 && pending[pending.size() - 1].dom == 0);
        @(negedge clk);
        hold_delivery = 1'b1;
        wait (!delivering);
        @(negedge clk);
        offset_units[0] = offset_units[0] + 128'sd5000 * NS_UNITS;
        step_epoch[0] = step_epoch[0] + 4'd1;
        @(negedge clk);
        hold_delivery = 1'b0;
        measuring[0] = 1'b0;
        begin
            int stale_before;
            int steps_before;
            stale_before = m[0].stale;
            steps_before = m[0].steps;
            run_intervals(6);
            if (m[0].stale == stale_before) fail("in-flight sample across a step not dropped");
            wait_locked(4'b0001, 60, "phase 4");
            if (m[0].steps != steps_before + 1)
                fail($sformatf("domain 0 took %0d steps after the outside step, expected 1",
                               m[0].steps - steps_before));
        end
        worst_te[0] = 0.0;
        measuring[0] = 1'b1;
        run_intervals(20);
        check_te(0, "phase 4");

        $display("phase 5: domain resets");
        hold_delivery = 1'b1;
        wait (!delivering);
        @(negedge clk);
        dom_rst = 4'b0001;
        reset_epoch[0] = reset_epoch[0] + 4'd1;
        @(negedge clk);
        model_reset(0);
        begin
            command_t want;
            want.dom = 0;
            want.op = `ATW_CLKOP_FREQ;
            want.value = '0;
            expect_cmds.push_back(want);
        end
        repeat (3) @(negedge clk);
        if (state[1:0] != `ATW_SERVO_FREE) fail("domain 0 not free in reset");
        if (seen_cmds.size() != 0) fail("command sent to a domain in reset");
        dom_rst = 4'b0000;
        repeat (3) @(negedge clk);
        compare_cmds();
        m[0].st = `ATW_SERVO_ACQUIRE;
        m[3].st = `ATW_SERVO_ACQUIRE;
        ref_servo = new();
        ref_servo.set_enable(1'b1);
        shadow_on = 1'b1;
        hold_delivery = 1'b0;
        measuring[0] = 1'b0;
        wait_locked(4'b1001, 60, "phase 5");
        if (m[3].steps != 1) fail($sformatf("domain 3 took %0d steps, expected 1", m[3].steps));
        run_intervals(4);

        $display("phase 6: lost samples on locked domain 3, P_HOLD %0d", p_hold);
        lost_samples(1'b1);
        check_te(3, "phase 6");
        $display("phase 6b: lost samples with P_HOLD 0");
        reg_access(1'b1, 0, -1, 32'd0, value);
        p_hold = 0;
        ref_servo.p_hold = 0;
        lost_samples(1'b0);
        check_te(3, "phase 6b");
        reg_access(1'b1, 0, -1, P_HOLD_RESET, value);
        reg_access(1'b0, 0, -1, 32'd0, value);
        if (value != P_HOLD_RESET) fail($sformatf("P_HOLD read back %0d", value));
        p_hold = P_HOLD_RESET;
        ref_servo.p_hold = P_HOLD_RESET;
        $display("phase 6: %0d integral-only commands matched the model", checked_holds);
        if (checked_holds < 9) fail($sformatf("only %0d integral-only commands checked", checked_holds));
        run_intervals(2);

        hold_delivery = 1'b1;
        wait (!delivering);
        repeat (4) @(negedge clk);
        for (int d = 0; d < ND; d++) check_counters(d);
        $display("%0d clock commands matched the model", checked_cmds);

        if (errors == 0) begin
            $display("TEST PASSED");
        end else begin
            $display("TEST FAILED: %0d errors", errors);
            $fatal(1, "servo unit test failed");
        end
        $finish;
    end

endmodule
