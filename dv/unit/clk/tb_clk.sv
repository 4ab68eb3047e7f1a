// Clock unit testbench

module tb_clk;

    localparam ND = 4;
    localparam TW = 110;
    localparam CYCLES = 60000;
    localparam WATCHDOG = 200000;
    localparam longint NS_PER_SEC = 64'd1000000000;

    // The step and slew unit visits one domain per cycle, four slots in turn
    localparam int SLOTS = 4;

    // One second in 2^-32 ns
    localparam logic [127:0] SECOND = 128'd1000000000 << 32;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    logic [ND-1:0]      dom_rst;
    logic               reg_valid;
    logic               reg_write;
    logic [15:0]        reg_addr;
    logic [31:0]        reg_wdata;
    logic [31:0]        reg_rdata;
    logic               reg_hit;
    logic               cmd_valid;
    logic [1:0]         cmd_dom;
    logic [1:0]         cmd_op;
    logic [TW-1:0]      cmd_value;
    logic [TW-1:0]      local_time;
    logic [ND*TW-1:0]   dom_time;
    logic [ND*4-1:0]    dom_step_epoch;
    logic [ND-1:0]      dom_stepped;
    logic [ND*48-1:0]   tod_sec;
    logic [ND*30-1:0]   tod_ns;
    logic [ND*16-1:0]   tod_frac;
    logic [ND*4-1:0]    tod_epoch;
    logic [11:0]        irq_event;

    atw_clk #(
        .NUM_DOMAINS(ND)
    ) dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .dom_rst       (dom_rst),
        .reg_valid     (reg_valid),
        .reg_write     (reg_write),
        .reg_addr      (reg_addr),
        .reg_wdata     (reg_wdata),
        .reg_rdata     (reg_rdata),
        .reg_hit       (reg_hit),
        .cmd_valid     (cmd_valid),
        .cmd_dom       (cmd_dom),
        .cmd_op        (cmd_op),
        .cmd_value     (cmd_value),
        .local_time    (local_time),
        .dom_time      (dom_time),
        .dom_step_epoch(dom_step_epoch),
        .dom_stepped   (dom_stepped),
        .tod_sec       (tod_sec),
        .tod_ns        (tod_ns),
        .tod_frac      (tod_frac),
        .tod_epoch     (tod_epoch),
        .irq_event     (irq_event)
    );

    // Model time is seconds and nanoseconds in 2^-32 ns, kept as one wide
    // signed count so steps and loads need no carry handling.
    typedef logic signed [127:0] total_t;

    function automatic total_t to_total(logic [TW-1:0] value, bit signed_sec);
        total_t sec;
        if (signed_sec) sec = {{80{value[109]}}, value[109:62]};
        else sec = {80'd0, value[109:62]};
        return sec * total_t'(SECOND) + (total_t'(value[61:32]) << 32) + total_t'(value[31:0]);
    endfunction

    function automatic logic [TW-1:0] from_total(total_t total);
        total_t sec;
        total_t rest;
        sec = total / total_t'(SECOND);
        rest = total - sec * total_t'(SECOND);
        if (rest < 0) begin
            sec = sec - 1;
            rest = rest + total_t'(SECOND);
        end
        return {sec[47:0], 30'(rest >> 32), rest[31:0]};
    endfunction

    // Model state, per domain
    total_t      m_local;
    logic [36:0] m_local_inc;
    total_t      m_time[ND];
    logic [37:0] m_inc[ND];
    logic [36:0] m_base[ND];
    logic [31:0] m_adj[ND];
    logic [31:0] m_rate[ND];
    logic [31:0] m_amount[ND];
    logic signed [63:0] m_left[ND];
    logic signed [63:0] m_step[ND];
    bit          m_visit[ND];
    logic signed [63:0] m_visit_left[ND];
    logic [31:0] m_visit_rate[ND];
    logic [36:0] m_visit_base[ND];
    bit          m_wait[ND];
    bit          m_wait_apb[ND];
    bit          m_wait_load[ND];
    logic [TW-1:0] m_wait_value[ND];
    logic [3:0]  m_epoch[ND];
    int          m_steps[ND];
    int          m_dropped[ND];
    logic [TW-1:0] m_set[ND];
    int          m_busy[ND];
    bit          m_pending[ND];
    bit          m_pending_load[ND];
    bit          m_stepped_now;

    // Step in flight: visible at apply_cycle
    longint      m_apply_cycle[ND];
    bit          m_apply_load[ND];
    total_t      m_apply_operand[ND];
    total_t      m_apply_base[ND];
    longint      m_take_cycle[ND];

    logic [TW-1:0] m_snap_local;
    logic [TW-1:0] m_snap[ND];

    longint cycle = 0;
    int     checks = 0;
    int     errors = 0;
    int     seed = 1;
    int     steps_done = 0;
    int     loads_done = 0;
    int     drops_seen = 0;
    int     rollovers = 0;
    int     slews_done = 0;
    int     snaps_done = 0;
    int     same_cycle = 0;
    int     apb_waited = 0;
    int     reset_ignored = 0;
    int     slew_clamped = 0;
    int     rises_seen = 0;
    int     stepped_seen = 0;
    logic [ND*4-1:0] last_step_epoch = '0;
    logic [ND-1:0]   last_dom_rst = '1;
    int     apb_gap = 0;
    bit     read_pending = 0;
    logic [31:0] read_expect;
    bit          read_hit;
    string  read_name;

    task automatic fail(string text);
        errors++;
        if (errors <= 20) $display("ERROR: cycle %0d %s", cycle, text);
    endtask

    // Compare every output with the model
    task automatic compare();
        logic [TW-1:0] expect_time;
        logic [11:0]   expect_irq;
        expect_time = from_total(m_local);
        checks++;
        if (local_time !== expect_time) fail($sformatf("LocalClock %h, model %h", local_time, expect_time));
        for (int d = 0; d < ND; d++) begin
            expect_time = from_total(m_time[d]);
            checks++;
            if (dom_time[d*TW +: TW] !== expect_time)
                fail($sformatf("domain %0d time %h, model %h", d, dom_time[d*TW +: TW], expect_time));
            if (dom_step_epoch[d*4 +: 4] !== m_epoch[d])
                fail($sformatf("domain %0d epoch %0d, model %0d", d, dom_step_epoch[d*4 +: 4], m_epoch[d]));
            if (tod_sec[d*48 +: 48] !== expect_time[109:62] || tod_ns[d*30 +: 30] !== expect_time[61:32] ||
                tod_frac[d*16 +: 16] !== expect_time[31:16] || tod_epoch[d*4 +: 4] !== m_epoch[d])
                fail($sformatf("domain %0d time of day differs", d));
        end
        expect_irq = m_stepped_now ? 12'h800 : 12'h000;
        if (irq_event !== expect_irq) fail($sformatf("irq_event %h, model %h", irq_event, expect_irq));
        if (read_pending) begin
            checks++;
            if (reg_hit !== read_hit || reg_rdata !== read_expect)
                fail($sformatf("access %s gave %h hit %b, model %h hit %b", read_name, reg_rdata, reg_hit, read_expect, read_hit));
        end else if (reg_hit || reg_rdata !== 32'd0) begin
            fail("register response without an access");
        end
        read_pending = 0;
    endtask

    function automatic logic [15:0] dom_addr(int d, int offset);
        return 16'h0400 + 16'h0100 + 16'(d * 'h40) + 16'(offset);
    endfunction

    // Random choices
    function automatic logic [TW-1:0] random_time();
        logic [47:0] sec;
        logic [29:0] ns;
        sec = 48'({$urandom} % 100000) + 48'd1000;
        case ($urandom % 4)
            0: ns = 30'd999999999 - 30'($urandom % 200);
            1: ns = 30'($urandom % 200);
            2: ns = 30'h3FFF_FFFF - 30'($urandom % 80000000);
            default: ns = 30'($urandom % 1000000000);
        endcase
        return {sec, ns, 32'($urandom)};
    endfunction

    function automatic logic [TW-1:0] random_offset();
        logic signed [47:0] sec;
        logic [29:0] ns;
        case ($urandom % 5)
            0: sec = 48'sd0;
            1: sec = -48'sd1;
            2: sec = 48'($signed($urandom % 200) - 100);
            default: sec = 48'($signed($urandom % 20) - 10);
        endcase
        // Nanoseconds of 10^9 and above carry into the seconds
        case ($urandom % 5)
            0: ns = 30'd999999999 - 30'($urandom % 50);
            1: ns = 30'($urandom % 50);
            2: ns = 30'h3FFF_FFFF - 30'($urandom % 80000000);
            default: ns = 30'($urandom % 1000000000);
        endcase
        return {sec, ns, 32'($urandom)};
    endfunction

    function automatic logic [36:0] random_inc();
        case ($urandom % 6)
            0: return {5'd31, 32'hFFFF_FFFF};
            1: return {5'd31, 32'($urandom)};
            2: return {5'd1, 32'($urandom)};
            3: return {5'd8, 32'd0};
            default: return {5'(4 + $urandom % 24), 32'($urandom)};
        endcase
    endfunction

    // Advance the model by one cycle with this cycle's inputs
    task automatic model_step(
        input bit apb, input bit write, input logic [15:0] addr, input logic [31:0] wdata,
        input bit servo, input logic [1:0] servo_dom, input logic [1:0] servo_op, input logic [TW-1:0] servo_value);
        bit          apb_dom;
        int          d;
        int          offset;
        bit          stepped;
        logic signed [63:0] slew_step;
        logic signed [63:0] limit_up;
        logic signed [63:0] limit_down;
        logic signed [63:0] share;
        bit          slot;
        bit          pending_before;
        bit          touch;
        bit          landing;
        total_t      next_time[ND];
        logic [37:0] next_inc[ND];
        logic signed [63:0] next_left[ND];
        logic signed [63:0] next_step[ND];
        bit          next_visit[ND];

        stepped = 0;

        // Register response of the next cycle, data only for reads
        if (apb) begin
            read_pending = 1;
            read_expect = 32'd0;
            read_name = $sformatf("%s %h", write ? "write" : "read", addr);
            read_hit = (addr >= 16'h0500 && addr < 16'h0500 + 16'(ND * 'h40)) ||
                       addr == 16'h0400 || (addr >= 16'h0410 && addr <= 16'h0424);
            if (addr >= 16'h0500 && addr < 16'h0600) begin
                d = (addr - 16'h0500) / 'h40;
                offset = (addr - 16'h0500) % 'h40;
                case (offset)
                    'h00: read_expect = m_snap[d][31:0];
                    'h04: read_expect = {2'd0, m_snap[d][61:32]};
                    'h08: read_expect = m_snap[d][93:62];
                    'h0C: read_expect = {16'd0, m_snap[d][109:94]};
                    'h10: read_expect = {27'd0, m_base[d][36:32]};
                    'h14: read_expect = m_base[d][31:0];
                    'h18: read_expect = m_adj[d];
                    'h1C: read_expect = m_dropped[d];
                    'h20: read_expect = m_set[d][31:0];
                    'h24: read_expect = {2'd0, m_set[d][61:32]};
                    'h28: read_expect = m_set[d][93:62];
                    'h2C: read_expect = {16'd0, m_set[d][109:94]};
                    'h34: read_expect = m_rate[d];
                    'h38: read_expect = m_left[d][63:32];
                    'h3C: read_expect = {16'(m_steps[d]), 12'd0, m_epoch[d]};
                    default: read_expect = 32'd0;
                endcase
            end else begin
                case (addr)
                    16'h0410: read_expect = m_snap_local[31:0];
                    16'h0414: read_expect = {2'd0, m_snap_local[61:32]};
                    16'h0418: read_expect = m_snap_local[93:62];
                    16'h041C: read_expect = {16'd0, m_snap_local[109:94]};
                    16'h0420: read_expect = {27'd0, m_local_inc[36:32]};
                    16'h0424: read_expect = m_local_inc[31:0];
                    default: read_expect = 32'd0;
                endcase
            end
            if (write) read_expect = 32'd0;
        end

        // LocalClock
        if (apb && write && addr == 16'h0400 && wdata[0]) begin
            m_snap_local = from_total(m_local);
            for (int k = 0; k < ND; k++) m_snap[k] = from_total(m_time[k]);
        end
        m_local = m_local + total_t'(m_local_inc);
        if (apb && write && addr == 16'h0420) m_local_inc[36:32] = wdata[4:0];
        if (apb && write && addr == 16'h0424) m_local_inc[31:0] = wdata;

        for (d = 0; d < ND; d++) begin
            bit take;
            bit take_apb;
            bit take_load;
            bit apb_cmd;
            bit apb_load;
            bit servo_time;
            logic [TW-1:0] operand;

            apb_dom = apb && write && addr >= dom_addr(d, 0) && addr < dom_addr(d, 'h40);
            offset = addr - dom_addr(d, 0);
            apb_cmd = apb_dom && offset == 'h30 && (wdata[1:0] == 2'd1 || wdata[1:0] == 2'd2);
            apb_load = wdata[1:0] == 2'd1;
            servo_time = servo && servo_dom == d && !dom_rst[d] && (servo_op == 2'd1 || servo_op == 2'd2);

            // Running clock and a step that lands in the next cycle
            slot = (cycle % SLOTS) == d;
            landing = m_apply_cycle[d] == cycle + 1;
            next_time[d] = m_time[d] + total_t'(m_inc[d]);
            if (from_total(next_time[d])[109:62] != from_total(m_time[d])[109:62]) rollovers++;
            if (landing) begin
                if (m_apply_load[d]) next_time[d] = m_apply_operand[d] + (next_time[d] - m_apply_base[d]);
                else next_time[d] = next_time[d] + m_apply_operand[d];
                m_epoch[d] = m_epoch[d] + 1;
                if (m_steps[d] < 65535) m_steps[d]++;
                stepped = 1;
            end

            // The increment takes the slew step held since the last visit
            next_inc[d] = 38'(m_base[d]) + 38'($signed(m_adj[d])) + 38'(m_step[d]);
            next_step[d] = m_step[d];
            next_left[d] = m_left[d];

            // A visit reads the slew in the domain's slot and writes the step
            // for the next four cycles one cycle later: a quarter of what is
            // left, at most SLEW_RATE forward and the smaller of SLEW_RATE and
            // half of INC back
            touch = landing || (apb_dom && offset == 'h30 && wdata[1:0] == 2'd3);
            if (m_visit[d] && !touch) begin
                limit_up = {32'd0, m_visit_rate[d]};
                limit_down = {28'd0, m_visit_base[d][36:1]};
                if (limit_down > limit_up) limit_down = limit_up;
                share = m_visit_left[d] >>> 2;
                if (share > limit_up) begin
                    slew_step = limit_up;
                end else if (share < -limit_down) begin
                    slew_step = -limit_down;
                    if (limit_down < limit_up) slew_clamped++;
                end else begin
                    slew_step = share;
                end
                next_step[d] = slew_step;
                next_left[d] = m_visit_left[d] - 4 * slew_step;
            end
            next_visit[d] = slot && !touch;
            if (next_visit[d]) begin
                m_visit_left[d] = m_left[d];
                m_visit_rate[d] = m_rate[d];
                m_visit_base[d] = m_base[d];
            end
            if (landing) begin
                next_left[d] = 0;
                next_step[d] = 0;
            end
            if (apb_dom && offset == 'h30 && wdata[1:0] == 2'd3) begin
                next_left[d] = {m_amount[d], 32'd0};
                next_step[d] = 0;
                slews_done++;
            end

            // Time commands, APB first, one in progress, started in the slot
            take = 0;
            take_apb = 0;
            take_load = 0;
            operand = servo_value;
            pending_before = m_pending[d];
            if (m_wait[d]) begin
                take = 1;
                take_apb = m_wait_apb[d];
                take_load = m_wait_load[d];
                operand = m_wait_value[d];
            end else if (m_busy[d] == 0) begin
                if (m_pending[d]) begin
                    take = 1;
                    take_apb = 1;
                    take_load = m_pending_load[d];
                    m_pending[d] = 0;
                end else if (apb_cmd) begin
                    take = 1;
                    take_apb = 1;
                    take_load = apb_load;
                end else if (servo_time) begin
                    take = 1;
                    take_load = servo_op == 2'd2;
                end
            end
            if ((m_wait[d] || m_busy[d] > 0 || pending_before) && apb_cmd) begin
                if (m_wait[d] || m_busy[d] > 0) apb_waited++;
                m_pending[d] = 1;
                m_pending_load[d] = apb_load;
            end
            if (take_apb) operand = m_set[d];
            if (apb_cmd && servo_time) same_cycle++;
            if (servo && servo_dom == d && dom_rst[d]) reset_ignored++;
            if (servo_time && (take_apb || m_wait[d] || m_busy[d] > 0)) begin
                m_dropped[d]++;
                drops_seen++;
            end
            if (m_busy[d] > 0) m_busy[d]--;
            if (take && !slot && !m_wait[d]) begin
                m_wait[d] = 1;
                m_wait_apb[d] = take_apb;
                m_wait_load[d] = take_load;
                m_wait_value[d] = operand;
            end else if (take && slot) begin
                m_wait[d] = 0;
                m_busy[d] = 3;
                m_apply_cycle[d] = cycle + 4;
                m_apply_load[d] = take_load;
                m_apply_operand[d] = to_total(operand, !take_load);
                m_take_cycle[d] = cycle;
                if (take_load) loads_done++;
                else steps_done++;
            end

            // Register writes and servo frequency
            if (apb_dom) begin
                case (offset)
                    'h10: m_base[d][36:32] = wdata[4:0];
                    'h14: m_base[d][31:0] = wdata;
                    'h1C: m_dropped[d] = 0;
                    'h20: m_set[d][31:0] = wdata;
                    'h24: m_set[d][61:32] = wdata[29:0];
                    'h28: m_set[d][93:62] = wdata;
                    'h2C: m_set[d][109:94] = wdata[15:0];
                    'h34: m_rate[d] = wdata;
                    'h38: m_amount[d] = wdata;
                    default: ;
                endcase
            end
            if (servo && servo_dom == d && !dom_rst[d] && servo_op == 2'd0) m_adj[d] = servo_value[31:0];
        end

        for (d = 0; d < ND; d++) begin
            // The load base is the clock in the cycle after the command
            if (m_take_cycle[d] == cycle) m_apply_base[d] = next_time[d];
            m_time[d] = next_time[d];
            m_inc[d] = next_inc[d];
            m_left[d] = next_left[d];
            m_step[d] = next_step[d];
            m_visit[d] = next_visit[d];
        end
        m_stepped_now = stepped;
    endtask

    // Watchdog
    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
    end

    initial begin
        bit          apb;
        bit          write;
        logic [15:0] addr;
        logic [31:0] wdata;
        bit          servo;
        logic [1:0]  servo_dom;
        logic [1:0]  servo_op;
        logic [TW-1:0] servo_value;
        int          phase;
        int          chase_dom;
        int          chase_until;
        int          d;
        logic [TW-1:0] value;
        logic [36:0] inc;

        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("tb_clk: seed %0d, %0d domains, %0d cycles", seed, ND, CYCLES);

        dom_rst = '1;
        reg_valid = 0;
        reg_write = 0;
        reg_addr = '0;
        reg_wdata = '0;
        cmd_valid = 0;
        cmd_dom = '0;
        cmd_op = '0;
        cmd_value = '0;

        // Reset values of the model
        m_local = 0;
        m_local_inc = 37'h0C_8000_0000;
        m_snap_local = '0;
        m_stepped_now = 0;
        for (int k = 0; k < ND; k++) begin
            m_time[k] = 0;
            m_inc[k] = 38'h0C_8000_0000;
            m_base[k] = 37'h0C_8000_0000;
            m_adj[k] = 0;
            m_rate[k] = 32'h0400_0000;
            m_amount[k] = 0;
            m_left[k] = 0;
            m_step[k] = 0;
            m_visit[k] = 0;
            m_wait[k] = 0;
            m_epoch[k] = 0;
            m_steps[k] = 0;
            m_dropped[k] = 0;
            m_set[k] = '0;
            m_busy[k] = 0;
            m_pending[k] = 0;
            m_pending_load[k] = 0;
            m_apply_cycle[k] = -1;
            m_take_cycle[k] = -1;
            m_snap[k] = '0;
        end

        repeat (4) @(posedge clk);
        @(negedge clk);
        rst_n = 1;
        model_step(0, 0, '0, '0, 0, '0, '0, '0);

        chase_dom = 0;
        chase_until = -1;
        for (int c = 0; c < CYCLES; c++) begin
            @(negedge clk);
            cycle++;
            compare();

            phase = c / 6000;
            apb = 0;
            write = 0;
            addr = '0;
            wdata = '0;
            servo = 0;
            servo_dom = '0;
            servo_op = '0;
            servo_value = '0;

            // Domain resets come and go, the clocks keep running
            if (phase >= 1 && $urandom % 500 == 0) dom_rst[$urandom % ND] ^= 1'b1;
            if (phase == 0 && c == 10) dom_rst = '0;

            // Register accesses at least four cycles apart
            if (apb_gap > 0) apb_gap--;
            if (apb_gap == 0 && chase_until >= c && $urandom % 2 == 0) begin
                // Step a domain whose servo step is still in progress
                apb = 1;
                apb_gap = 4;
                write = 1;
                d = chase_dom;
                addr = dom_addr(d, 'h30);
                wdata = 32'd2;
                chase_until = -1;
            end else if (apb_gap == 0 && $urandom % 3 == 0) begin
                apb = 1;
                apb_gap = 4;
                d = $urandom % ND;
                case ($urandom % 24)
                    0, 1: begin
                        // Load a time near a second boundary
                        write = 1;
                        value = random_time();
                        addr = dom_addr(d, 'h20 + 4 * ($urandom % 4));
                        case (addr[3:2])
                            0: wdata = value[31:0];
                            1: wdata = {2'd0, value[61:32]};
                            2: wdata = value[93:62];
                            default: wdata = {16'd0, value[109:94]};
                        endcase
                    end
                    2, 3: begin
                        write = 1;
                        value = random_offset();
                        addr = dom_addr(d, 'h20 + 4 * ($urandom % 4));
                        case (addr[3:2])
                            0: wdata = value[31:0];
                            1: wdata = {2'd0, value[61:32]};
                            2: wdata = value[93:62];
                            default: wdata = {16'd0, value[109:94]};
                        endcase
                    end
                    4, 5, 6: begin
                        write = 1;
                        addr = dom_addr(d, 'h30);
                        wdata = ($urandom % 3 == 0) ? 32'd1 : 32'd2;
                    end
                    7: begin
                        write = 1;
                        inc = random_inc();
                        addr = dom_addr(d, ($urandom % 2) ? 'h10 : 'h14);
                        wdata = addr[2] ? inc[31:0] : {27'd0, inc[36:32]};
                    end
                    8: begin
                        write = 1;
                        inc = random_inc();
                        addr = ($urandom % 2) ? 16'h0420 : 16'h0424;
                        wdata = addr[2] ? inc[31:0] : {27'd0, inc[36:32]};
                    end
                    9: begin
                        // Slew either way
                        write = 1;
                        addr = dom_addr(d, 'h38);
                        wdata = 32'($signed($urandom % 2001) - 1000);
                    end
                    10: begin
                        write = 1;
                        addr = dom_addr(d, 'h34);
                        case ($urandom % 3)
                            0: wdata = 32'h0400_0000;
                            1: wdata = 32'($urandom % 32'h4000_0000);
                            default: wdata = $urandom;
                        endcase
                    end
                    11, 12: begin
                        write = 1;
                        addr = dom_addr(d, 'h30);
                        wdata = 32'd3;
                    end
                    13, 14: begin
                        write = 1;
                        addr = 16'h0400;
                        wdata = 32'd1;
                        snaps_done++;
                    end
                    15: begin
                        write = 1;
                        addr = dom_addr(d, 'h1C);
                        wdata = $urandom;
                    end
                    16, 17, 18, 19: begin
                        addr = dom_addr(d, 4 * ($urandom % 16));
                    end
                    default: begin
                        addr = 16'h0400 + 16'(4 * ($urandom % 10));
                    end
                endcase
            end

            // Servo commands, sometimes in the same cycle as an APB step
            if ($urandom % (phase == 2 ? 4 : 40) == 0 || (apb && write && addr[5:0] == 6'h30 && $urandom % 2 == 0)) begin
                servo = 1;
                servo_dom = (apb && write && addr[5:0] == 6'h30) ? 2'(d) : 2'($urandom % ND);
                case ($urandom % 6)
                    0: begin
                        servo_op = 2'd2;
                        servo_value = random_time();
                    end
                    1, 2: begin
                        servo_op = 2'd1;
                        servo_value = random_offset();
                        if (!apb && $urandom % 4 == 0) begin
                            chase_dom = servo_dom;
                            chase_until = c + 3;
                        end
                    end
                    default: begin
                        servo_op = 2'd0;
                        servo_value = {78'd0, 32'($signed($urandom % 2000001) - 1000000)};
                    end
                endcase
            end

            reg_valid = apb;
            reg_write = write;
            reg_addr = addr;
            reg_wdata = wdata;
            cmd_valid = servo;
            cmd_dom = servo_dom;
            cmd_op = servo_op;
            cmd_value = servo_value;
            model_step(apb, write, addr, wdata, servo, servo_dom, servo_op, servo_value);

            // Check the advance pulses against the epochs and count the dom_rst rises
            #1;
            for (int k = 0; k < ND; k++) begin
                if (dom_stepped[k] !== (dom_step_epoch[k*4+:4] != last_step_epoch[k*4+:4])) begin
                    fail($sformatf("domain %0d: dom_stepped %b with step epoch %h after %h", k, dom_stepped[k],
                                   dom_step_epoch[k*4+:4], last_step_epoch[k*4+:4]));
                end
                if (dom_rst[k] && !last_dom_rst[k]) rises_seen++;
                if (dom_stepped[k]) stepped_seen++;
            end
            last_step_epoch = dom_step_epoch;
            last_dom_rst = dom_rst;

            if (c % 10000 == 0) begin
                $display("tb_clk: cycle %0d, %0d checks, %0d steps, %0d loads, %0d servo drops, %0d errors",
                         c, checks, steps_done, loads_done, drops_seen, errors);
            end
            if (errors > 20) break;
        end

        $display("tb_clk: %0d dom_rst rises, %0d step pulses", rises_seen, stepped_seen);
        $display("tb_clk: %0d same-cycle servo and APB steps, %0d APB steps behind a servo step, %0d servo commands in domain reset, %0d clamped slew cycles",
                 same_cycle, apb_waited, reset_ignored, slew_clamped);
        $display("tb_clk: %0d checks, %0d steps, %0d loads, %0d slews, %0d snapshots, %0d servo drops, %0d second rollovers",
                 checks, steps_done, loads_done, slews_done, snaps_done, drops_seen, rollovers);
        if (steps_done < 100 || loads_done < 50 || drops_seen < 10 || slews_done < 20 || snaps_done < 20 || rollovers < 20 ||
            rises_seen < 5 || stepped_seen < 100 || same_cycle < 5 || apb_waited < 10 || reset_ignored < 5 || slew_clamped < 10) begin
            $display("ERROR: too little coverage");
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
