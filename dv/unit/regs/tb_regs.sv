// APB slave, global register and counter store testbench

// A unit of counters behind the counter store, decoding one word per counter
module tb_regs_counters #(
    parameter int N = 40,
    parameter int STEP_W = 1,
    parameter int MAX_STEP = 1,
    parameter logic [N-1:0] WIDE = '0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid,
    input  logic              write,
    input  logic [15:0]       addr,
    input  logic [N*STEP_W-1:0] inc,
    output logic [31:0]       rdata,
    output logic              hit
);
    localparam int INDEX_W = $clog2(N);

    wire select = valid && addr[9:0] < 10'(4 * N) && addr[1:0] == 2'b00;

    always @(posedge clk) hit <= rst_n && select;

    atw_count_store #(
        .NUM_COUNTERS(N),
        .STEP_W      (STEP_W),
        .MAX_STEP    (MAX_STEP),
        .WIDE        (WIDE)
    ) u_store (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc      (inc),
        .cmd_read (select && !write),
        .cmd_clear(select && write),
        .cmd_index(addr[INDEX_W+1:2]),
        .rd_data  (rdata)
    );
endmodule

module tb_regs;

    localparam NP = 4;
    localparam ND = 4;
    localparam WATCHDOG = 500000;
    localparam ROUNDS = 3000;
    localparam NU = 7 + NP;
    localparam ACCESS_CYCLES = 6;
    localparam COUNT_ROUNDS = 4000;

    // Counter units: 40 counters in memory in the servo window (unit 1), 10 in
    // flops in the sync window (unit 2), and 80 single-step counters in memory
    // in the peer delay window (unit 3), as the peer delay block has at 8
    // ports; counters 5 and 6 of each ten of the first two take up to one step
    // per port in a cycle. Unit u decodes the window u + 1.
    localparam CN_MEM = 40;
    localparam CN_FLOP = 10;
    localparam CN_LARGE = 80;
    localparam STEP_W = 4;
    localparam MAX_STEP = NP;
    localparam int UNITS = 3;
    localparam int COUNTER_WINDOW[UNITS] = '{2, 3, 4};
    localparam int COUNTERS[UNITS] = '{CN_MEM, CN_FLOP, CN_LARGE};

    function automatic logic [CN_MEM-1:0] wide_mask(int n);
        logic [CN_MEM-1:0] mask = '0;
        for (int k = 0; k < n; k++) mask[k] = (k % 10 == 5) || (k % 10 == 6);
        return mask;
    endfunction

    localparam logic [CN_MEM-1:0] WIDE_MEM = wide_mask(CN_MEM);
    localparam logic [CN_FLOP-1:0] WIDE_FLOP = CN_FLOP'(wide_mask(CN_FLOP));

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    always #5 clk = ~clk;

    logic        psel = 1'b0;
    logic        penable = 1'b0;
    logic        pwrite = 1'b0;
    logic [15:0] paddr = '0;
    logic [31:0] pwdata = '0;
    logic [3:0]  pstrb = '0;
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
    logic        irq;

    // Unit buses, unit 0 is the clock window
    logic [NU-1:0]    unit_valid;
    logic [NU-1:0]    unit_write;
    logic [NU*16-1:0] unit_addr;
    logic [NU*32-1:0] unit_wdata;
    logic [NU*32-1:0] unit_rdata;
    logic [NU-1:0]    unit_hit;

    // Every access the global block takes, as seen inside it
    wire        reg_valid = dut.bus_valid_reg;
    wire        reg_write = dut.bus_write_reg;
    wire [15:0] reg_addr = dut.bus_addr_reg;
    wire [31:0] reg_wdata = dut.bus_wdata_reg;

    logic [NP-1:0]    link_up = '1;
    logic [`ATW_IRQ_W-1:0] irq_event = '0;
    logic [63:0]      clock_id;
    logic             clock_id_set;
    logic [ND-1:0]    dom_enable;
    logic [ND*8-1:0]  dom_number;
    logic [ND*4-1:0]  dom_major;
    logic [ND*8-1:0]  dom_minor;
    logic [NP-1:0]    port_rst;
    logic [ND-1:0]    dom_rst;
    logic [ND-1:0]    dom_rst_rise;
    logic [NP*4-1:0]  port_epoch;
    logic [ND*4-1:0]  dom_epoch;

    // A second unit that decodes one word in the clock window
    logic [31:0] other_rdata;
    logic        other_hit;
    logic [31:0] other_value;

    wire        other_valid = unit_valid[0];
    wire        other_write = unit_write[0];
    wire [15:0] other_addr = unit_addr[15:0];
    wire [31:0] other_wdata = unit_wdata[31:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            other_hit <= 1'b0;
            other_rdata <= '0;
            other_value <= 32'h0404_0404;
        end else begin
            other_hit <= other_valid && other_addr == 16'h0404;
            other_rdata <= (other_valid && other_addr == 16'h0404 && !other_write) ? other_value : '0;
            if (other_valid && other_write && other_addr == 16'h0404) other_value <= other_wdata;
        end
    end

    // Counter units and their increments
    logic [CN_MEM*STEP_W-1:0]  inc_mem = '0;
    logic [CN_FLOP*STEP_W-1:0] inc_flop = '0;
    logic [CN_LARGE-1:0]       inc_large = '0;
    logic [31:0] mem_rdata;
    logic        mem_hit;
    logic [31:0] flop_rdata;
    logic        flop_hit;
    logic [31:0] large_rdata;
    logic        large_hit;

    tb_regs_counters #(
        .N       (CN_MEM),
        .STEP_W  (STEP_W),
        .MAX_STEP(MAX_STEP),
        .WIDE    (WIDE_MEM)
    ) u_cnt_mem (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(unit_valid[1]),
        .write(unit_write[1]),
        .addr (unit_addr[16 +: 16]),
        .inc  (inc_mem),
        .rdata(mem_rdata),
        .hit  (mem_hit)
    );

    tb_regs_counters #(
        .N       (CN_FLOP),
        .STEP_W  (STEP_W),
        .MAX_STEP(MAX_STEP),
        .WIDE    (WIDE_FLOP)
    ) u_cnt_flop (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(unit_valid[2]),
        .write(unit_write[2]),
        .addr (unit_addr[32 +: 16]),
        .inc  (inc_flop),
        .rdata(flop_rdata),
        .hit  (flop_hit)
    );

    tb_regs_counters #(
        .N(CN_LARGE)
    ) u_cnt_large (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(unit_valid[3]),
        .write(unit_write[3]),
        .addr (unit_addr[48 +: 16]),
        .inc  (inc_large),
        .rdata(large_rdata),
        .hit  (large_hit)
    );

    // The remaining units stay silent
    always @(*) begin
        unit_rdata = '0;
        unit_hit = '0;
        unit_rdata[31:0] = other_rdata;
        unit_hit[0] = other_hit;
        unit_rdata[32 +: 32] = mem_rdata;
        unit_hit[1] = mem_hit;
        unit_rdata[64 +: 32] = flop_rdata;
        unit_hit[2] = flop_hit;
        unit_rdata[96 +: 32] = large_rdata;
        unit_hit[3] = large_hit;
    end

    // Each unit sees exactly the accesses of its own window, one cycle later
    logic        last_valid = 1'b0;
    logic        last_write;
    logic [15:0] last_addr;
    logic [31:0] last_wdata;

    always @(posedge clk) begin
        if (rst_n) begin
            for (int u = 0; u < NU; u++) begin
                if (unit_valid[u] !== (last_valid && last_addr[15:10] == u + 1))
                    fail($sformatf("unit %0d bus valid %b after access to %h", u, unit_valid[u], last_addr));
                if (unit_valid[u] && (unit_addr[u*16 +: 16] !== last_addr || unit_write[u] !== last_write ||
                                      unit_wdata[u*32 +: 32] !== last_wdata))
                    fail($sformatf("unit %0d bus differs from the access", u));
            end
        end
        last_valid <= rst_n && reg_valid;
        last_write <= reg_write;
        last_addr <= reg_addr;
        last_wdata <= reg_wdata;
    end

    atw_regs #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND),
        .FIFO_DEPTH (16),
        .NUM_UNITS  (NU)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_apb_psel       (psel),
        .s_apb_penable    (penable),
        .s_apb_pwrite     (pwrite),
        .s_apb_paddr      (paddr),
        .s_apb_pwdata     (pwdata),
        .s_apb_pstrb      (pstrb),
        .s_apb_pprot      (3'd0),
        .s_apb_prdata     (prdata),
        .s_apb_pready     (pready),
        .s_apb_pslverr    (pslverr),
        .irq              (irq),
        .unit_valid       (unit_valid),
        .unit_write       (unit_write),
        .unit_addr        (unit_addr),
        .unit_wdata       (unit_wdata),
        .unit_rdata       (unit_rdata),
        .unit_hit         (unit_hit),
        .port_link_up     (link_up),
        .irq_event        (irq_event),
        .cfg_clock_id     (clock_id),
        .cfg_clock_id_set (clock_id_set),
        .cfg_dom_enable   (dom_enable),
        .cfg_dom_number   (dom_number),
        .cfg_dom_major_sdo(dom_major),
        .cfg_dom_minor_sdo(dom_minor),
        .port_rst         (port_rst),
        .dom_rst          (dom_rst),
        .dom_rst_rise     (dom_rst_rise),
        .port_epoch       (port_epoch),
        .dom_epoch        (dom_epoch)
    );

    int seed = 1;
    int errors = 0;
    int checks = 0;
    int accesses = 0;
    int slverr_seen = 0;
    int dom_rises = 0;
    int clock_id_ignored = 0;

    // Register model
    logic [31:0] m_scratch;
    logic [`ATW_IRQ_W-1:0] m_status;
    logic [`ATW_IRQ_W-1:0] m_enable;
    logic        m_irq;
    logic [31:0] m_status_read;
    logic [63:0] m_clock_id;
    logic        m_clock_id_set;
    logic [NP-1:0] m_port_reset;
    logic [ND-1:0] m_dom_reset;
    logic [31:0] m_dom_cfg[ND];
    logic [NP-1:0] m_port_rst;
    logic [ND-1:0] m_dom_rst;
    logic [ND-1:0] m_dom_rise;
    logic [3:0]  m_port_epoch[NP];
    logic [3:0]  m_dom_epoch[ND];

    task automatic fail(string text);
        errors++;
        if (errors <= 20) $display("ERROR: %0t %s", $time, text);
    endtask

    // One APB transfer, counting the access cycles
    task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
        int cycles;
        @(negedge clk);
        psel = 1;
        penable = 0;
        pwrite = write;
        paddr = addr;
        pwdata = data;
        pstrb = strobe;
        @(negedge clk);
        penable = 1;
        cycles = 1;
        while (!pready) begin
            @(negedge clk);
            cycles++;
        end
        rdata = prdata;
        error = pslverr;
        @(posedge clk);
        #1;
        psel = 0;
        penable = 0;
        accesses++;
        checks++;
        if (cycles != ACCESS_CYCLES) fail($sformatf("access to %h took %0d access cycles", addr, cycles));
        if (error) slverr_seen++;
    endtask

    function automatic bit decoded(logic [15:0] addr);
        if (addr == 16'h0404) return 1;
        if (addr inside {16'h0000, 16'h0004, 16'h0008, 16'h0010, 16'h0014, 16'h0020, 16'h0024,
                         16'h0030, 16'h0034, 16'h0050, 16'h0054}) return 1;
        if (addr >= 16'h0040 && addr < 16'h0040 + 4 * ND && addr[1:0] == 0) return 1;
        if (counter_unit(addr) >= 0) return 1;
        return 0;
    endfunction

    function automatic logic [31:0] model_read(logic [15:0] addr);
        logic [31:0] value;
        value = '0;
        case (addr)
            16'h0000: value = 32'h4154_5750;
            16'h0004: value = {16'd0, 8'd16, 4'(ND), 4'(NP)};
            16'h0008: value = m_scratch;
            16'h0010: value = 32'(m_status);
            16'h0014: value = 32'(m_enable);
            16'h0020: value = m_clock_id[31:0];
            16'h0024: value = m_clock_id[63:32];
            16'h0030: value = {{(32-NP){1'b0}}, m_port_reset};
            16'h0034: value = {{(32-ND){1'b0}}, m_dom_reset};
            16'h0050: for (int p = 0; p < NP; p++) value[4*p +: 4] = m_port_epoch[p];
            16'h0054: for (int d = 0; d < ND; d++) value[4*d +: 4] = m_dom_epoch[d];
            16'h0404: value = dut_other();
            default: begin
                if (addr >= 16'h0040 && addr < 16'h0040 + 4 * ND) value = m_dom_cfg[(addr - 16'h0040) / 4];
            end
        endcase
        return value;
    endfunction

    function automatic logic [31:0] dut_other();
        return other_value;
    endfunction

    // Track derived resets and epochs every cycle
    always @(posedge clk) begin
        logic [NP-1:0] port_next;
        logic [ND-1:0] dom_next;
        if (rst_n) begin
            checks++;
            if (port_rst !== m_port_rst || dom_rst !== m_dom_rst)
                fail($sformatf("resets %b %b, model %b %b", port_rst, dom_rst, m_port_rst, m_dom_rst));
            if (dom_rst_rise !== m_dom_rise)
                fail($sformatf("dom_rst_rise %b, model %b", dom_rst_rise, m_dom_rise));
            dom_rises += $countones(m_dom_rise);
            for (int p = 0; p < NP; p++) begin
                if (port_epoch[4*p +: 4] !== m_port_epoch[p]) fail($sformatf("port %0d epoch %0d, model %0d", p, port_epoch[4*p +: 4], m_port_epoch[p]));
            end
            for (int d = 0; d < ND; d++) begin
                if (dom_epoch[4*d +: 4] !== m_dom_epoch[d]) fail($sformatf("domain %0d epoch %0d, model %0d", d, dom_epoch[4*d +: 4], m_dom_epoch[d]));
                if (dom_enable[d] !== m_dom_cfg[d][0] || dom_number[8*d +: 8] !== m_dom_cfg[d][15:8] ||
                    dom_major[4*d +: 4] !== m_dom_cfg[d][19:16] || dom_minor[8*d +: 8] !== m_dom_cfg[d][27:20])
                    fail($sformatf("domain %0d configuration outputs differ", d));
            end
            if (clock_id !== m_clock_id) fail("cfg_clock_id differs");
            if (clock_id_set !== m_clock_id_set) fail($sformatf("cfg_clock_id_set %b, model %b", clock_id_set, m_clock_id_set));
            // The interrupt output is registered, one cycle behind the status
            if (irq !== m_irq) fail($sformatf("irq %b, model %b", irq, m_irq));
            m_irq <= |(m_status & m_enable);
            port_next = m_port_reset | ~link_up;
            for (int d = 0; d < ND; d++) dom_next[d] = m_dom_reset[d] | ~m_dom_cfg[d][0];
            for (int p = 0; p < NP; p++) if (port_next[p] && !m_port_rst[p]) m_port_epoch[p]++;
            for (int d = 0; d < ND; d++) if (dom_next[d] && !m_dom_rst[d]) m_dom_epoch[d]++;
            m_port_rst <= port_next;
            m_dom_rst <= dom_next;
            m_dom_rise <= dom_next & ~m_dom_rst;
        end
    end

    // Apply a write to the model in the cycle the register bus carries it
    always @(posedge clk) begin
        if (rst_n) begin
            logic [`ATW_IRQ_W-1:0] status_next;
            status_next = m_status;
            if (reg_valid && !reg_write && reg_addr == 16'h0010) m_status_read <= 32'(m_status);
            if (reg_valid && reg_write) begin
                case (reg_addr)
                    16'h0008: m_scratch <= reg_wdata;
                    16'h0010: status_next = status_next & ~reg_wdata[`ATW_IRQ_W-1:0];
                    16'h0014: m_enable <= reg_wdata[`ATW_IRQ_W-1:0];
                    // CLOCK_ID is locked by the write of its high word until the core reset
                    16'h0020: begin
                        if (m_clock_id_set) clock_id_ignored++;
                        else m_clock_id[31:0] <= reg_wdata;
                    end
                    16'h0024: begin
                        if (m_clock_id_set) begin
                            clock_id_ignored++;
                        end else begin
                            m_clock_id[63:32] <= reg_wdata;
                            m_clock_id_set <= 1'b1;
                        end
                    end
                    16'h0030: m_port_reset <= reg_wdata[NP-1:0];
                    16'h0034: m_dom_reset <= reg_wdata[ND-1:0];
                    default: begin
                        if (reg_addr >= 16'h0040 && reg_addr < 16'h0040 + 4 * ND)
                            m_dom_cfg[(reg_addr - 16'h0040) / 4] <= reg_wdata & 32'h0FFF_FF01;
                    end
                endcase
            end
            m_status <= status_next | irq_event;
        end
    end

    // Counter model. A counter access takes effect in the third access cycle:
    // a read returns every increment of the cycles before it, and a clear keeps
    // the increment of its own cycle.
    int unsigned m_count[UNITS][CN_LARGE];
    int          cycle = 0;
    int          traffic = 0;
    bit          ev_valid = 0;
    bit          ev_write;
    int          ev_unit;
    int          ev_index;
    int          ev_cycle;
    bit          ev_expect_valid = 0;
    int unsigned ev_expect;
    int          counter_reads = 0;
    int          cov_read_step = 0;
    int          cov_clear_step = 0;
    int          cov_flush_step = 0;
    int          cov_read_zero = 0;
    int          cov_read_bypass = 0;
    int          cov_reset_read = 0;
    int          after_reset = 0;

    function automatic int counter_unit(logic [15:0] addr);
        for (int c = 0; c < UNITS; c++)
            if (addr[15:10] == COUNTER_WINDOW[c] && addr[9:0] < 10'(4 * COUNTERS[c]) && addr[1:0] == 0) return c;
        return -1;
    endfunction

    function automatic int unsigned step_of(int c, int k);
        if (c == 0) return WIDE_MEM[k] ? int'(inc_mem[k*STEP_W +: STEP_W]) : int'(inc_mem[k*STEP_W]);
        if (c == 2) return int'(inc_large[k]);
        return WIDE_FLOP[k] ? int'(inc_flop[k*STEP_W +: STEP_W]) : int'(inc_flop[k*STEP_W]);
    endfunction

    always @(posedge clk) begin
        if (!rst_n) begin
            foreach (m_count[c, k]) m_count[c][k] = 0;
            ev_valid = 0;
            ev_expect_valid = 0;
            after_reset = 0;
        end else begin
            // Note an access to a counter in its setup cycle
            if (psel && !penable && !(pwrite && pstrb != 4'hF) && counter_unit(paddr) >= 0) begin
                ev_valid = 1;
                ev_write = pwrite;
                ev_unit = counter_unit(paddr);
                ev_index = paddr[9:2];
                ev_cycle = cycle + 3;
                if (after_reset == 0 && !pwrite) cov_reset_read++;
            end
            if (ev_valid && ev_cycle == cycle) begin
                if (step_of(ev_unit, ev_index) != 0) begin
                    if (ev_write) cov_clear_step++;
                    else cov_read_step++;
                end
                if (!ev_write) begin
                    ev_expect = m_count[ev_unit][ev_index];
                    ev_expect_valid = 1;
                    counter_reads++;
                end else begin
                    m_count[ev_unit][ev_index] = 0;
                end
                ev_valid = 0;
            end
            for (int c = 0; c < UNITS; c++) begin
                for (int k = 0; k < COUNTERS[c]; k++) begin
                    longint unsigned next;
                    next = longint'(m_count[c][k]) + step_of(c, k);
                    m_count[c][k] = (next > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : next[31:0];
                end
            end
            if (pready && ev_expect_valid) begin
                checks++;
                if (prdata !== ev_expect)
                    fail($sformatf("counter %0d in window %0d read %0d, model %0d", ev_index, COUNTER_WINDOW[ev_unit], prdata, ev_expect));
                ev_expect_valid = 0;
            end
            after_reset++;

            // Count the coincidences the test must reach, from the store's own view
            for (int k = 0; k < CN_MEM; k++) begin
                if (u_cnt_mem.u_store.visit_hit[k] && !u_cnt_mem.u_store.cmd_read_reg && step_of(0, k) != 0)
                    cov_flush_step++;
            end
            if (u_cnt_mem.u_store.cmd_read_reg && u_cnt_mem.u_store.zero_flag[u_cnt_mem.u_store.cmd_index_reg])
                cov_read_zero++;
            if (u_cnt_mem.u_store.g_memory.fetch_read_reg && u_cnt_mem.u_store.g_memory.last_valid_reg &&
                u_cnt_mem.u_store.g_memory.last_index_reg == u_cnt_mem.u_store.g_memory.fetch_index_reg &&
                !u_cnt_mem.u_store.g_memory.fetch_zero_reg)
                cov_read_bypass++;
        end
        cycle++;
    end

    // Increments: none, sparse, dense, or every counter at its largest step
    always @(negedge clk) begin
        for (int k = 0; k < CN_LARGE; k++) begin
            int unsigned value;
            case (traffic)
                1: value = ($urandom % 8 == 0) ? 1 + $urandom % MAX_STEP : 0;
                2: value = ($urandom % 2 == 0) ? 1 + $urandom % MAX_STEP : 0;
                3: value = MAX_STEP;
                default: value = 0;
            endcase
            inc_large[k] <= (value != 0);
            if (k < CN_MEM) inc_mem[k*STEP_W +: STEP_W] <= WIDE_MEM[k] ? STEP_W'(value) : STEP_W'(value != 0);
            if (k < CN_FLOP) inc_flop[k*STEP_W +: STEP_W] <= WIDE_FLOP[k] ? STEP_W'(value) : STEP_W'(value != 0);
        end
    end

    // Reset values of the register model
    task automatic model_reset();
        m_scratch = '0;
        m_status = '0;
        m_enable = '0;
        m_irq = 0;
        m_clock_id = '0;
        m_clock_id_set = 0;
        m_port_reset = '0;
        m_dom_reset = '0;
        m_port_rst = '1;
        m_dom_rst = '1;
        m_dom_rise = '0;
        for (int d = 0; d < ND; d++) begin
            m_dom_cfg[d] = {4'd0, 8'd0, 4'd1, 8'(d), 8'd0};
            m_dom_epoch[d] = '0;
        end
        for (int p = 0; p < NP; p++) m_port_epoch[p] = '0;
    endtask

    // Pull the core reset low for one cycle; the next access starts in the
    // first cycle after it
    task automatic core_reset();
        @(negedge clk);
        rst_n = 0;
        model_reset();
        fork
            begin
                @(negedge clk);
                rst_n = 1;
            end
        join_none
    endtask

    function automatic logic [15:0] counter_addr(int c, int k);
        return 16'(COUNTER_WINDOW[c] * 'h400 + 4 * k);
    endfunction

    // Watchdog
    initial begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $fatal(1);
    end

    // Random interrupt events and link changes
    always @(negedge clk) begin
        if (rst_n) begin
            irq_event <= ($urandom % 8 == 0) ? `ATW_IRQ_W'(1 << ($urandom % `ATW_IRQ_W)) : '0;
            if ($urandom % 300 == 0) link_up[$urandom % NP] <= ~link_up[$urandom % NP];
        end
    end

    initial begin
        logic [31:0] rdata;
        logic [31:0] expect_data;
        logic [15:0] addr;
        logic [31:0] data;
        logic [3:0]  strobe;
        bit          error;
        bit          write;

        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("tb_regs: seed %0d, %0d ports, %0d domains", seed, NP, ND);

        model_reset();

        // Resets are high and nothing is issued during core reset
        repeat (4) @(posedge clk);
        #1;
        checks++;
        if (port_rst !== '1 || dom_rst !== '1) fail("port or domain reset low during core reset");
        if (dom_rst_rise !== '0) fail("dom_rst_rise high during core reset");
        if (clock_id_set !== 1'b0) fail("cfg_clock_id_set high during core reset");
        @(negedge clk);
        rst_n = 1;

        // Write the identity low word twice, then the high word, which locks both
        $display("tb_regs: CLOCK_ID writes before and after the lock");
        apb(1, 16'h0020, 32'h1111_2222, 4'hF, rdata, error);
        apb(1, 16'h0020, 32'h3333_4444, 4'hF, rdata, error);
        checks++;
        if (clock_id_set !== 1'b0) fail("cfg_clock_id_set high after a write of CLOCK_ID_LO alone");
        apb(1, 16'h0024, 32'h5555_6666, 4'hF, rdata, error);
        apb(1, 16'h0020, 32'h7777_8888, 4'hF, rdata, error);
        apb(1, 16'h0024, 32'h9999_AAAA, 4'hF, rdata, error);
        checks++;
        if (clock_id !== 64'h5555_6666_3333_4444 || clock_id_set !== 1'b1)
            fail($sformatf("CLOCK_ID %h set %b after the lock, expected 5555666633334444 set 1", clock_id, clock_id_set));

        for (int round = 0; round < ROUNDS; round++) begin
            write = $urandom % 2;
            case ($urandom % 8)
                0: addr = 16'h0400 + 16'($urandom % 16) * 4;
                1: addr = 16'($urandom);
                2: addr = 16'h0040 + 16'($urandom % 6) * 4;
                default: addr = 16'($urandom % 24) * 4;
            endcase
            if ($urandom % 10 == 0) addr = 16'h0010;
            data = $urandom;
            if (addr == 16'h0030) data = data & 32'h0000_0001;
            strobe = write ? (($urandom % 6 == 0) ? 4'($urandom) : 4'hF) : 4'h0;
            expect_data = model_read(addr);
            apb(write, addr, data, strobe, rdata, error);
            checks++;
            if (error !== (!decoded(addr) || (write && strobe != 4'hF)))
                fail($sformatf("%s %h strobe %h: PSLVERR %b", write ? "write" : "read", addr, strobe, error));
            if (!write && decoded(addr) && counter_unit(addr) < 0 && addr != 16'h0010 && addr != 16'h0050 && addr != 16'h0054 && rdata !== expect_data)
                fail($sformatf("read %h gave %h, model %h", addr, rdata, expect_data));
            if (!write && addr == 16'h0010 && rdata !== m_status_read)
                fail($sformatf("IRQ_STATUS read %h, model %h", rdata, m_status_read));
            if (write && rdata !== 0) fail("PRDATA not zero on a write");
            if (round % 1000 == 0) $display("tb_regs: round %0d, %0d checks, %0d errors", round, checks, errors);
        end

        // Counter reads and clears under every density of increments, with a
        // core reset in mid-traffic followed by a read of every counter
        $display("tb_regs: counter reads and clears under increments");
        for (int round = 0; round < COUNT_ROUNDS; round++) begin
            int c;
            int k;
            if (round % 100 == 0) traffic = $urandom % 4;
            if (round % 1000 == 500) begin
                traffic = 3 - (round / 1000) % 2;
                core_reset();
                for (int r = 0; r < UNITS; r++) begin
                    for (int n = 0; n < COUNTERS[r]; n++) begin
                        apb(0, counter_addr(r, n), 32'd0, 4'h0, rdata, error);
                        if (error) fail($sformatf("read of counter %0d in window %0d failed", n, COUNTER_WINDOW[r]));
                    end
                end
            end
            case ($urandom % 8)
                0, 1: c = 1;
                2, 3: c = 2;
                default: c = 0;
            endcase
            k = $urandom % COUNTERS[c];
            addr = counter_addr(c, k);
            case ($urandom % 8)
                0, 1: begin
                    apb(1, addr, $urandom, 4'hF, rdata, error);
                    apb(0, addr, 32'd0, 4'h0, rdata, error);
                end
                2: apb(1, addr, $urandom, 4'hF, rdata, error);
                default: apb(0, addr, 32'd0, 4'h0, rdata, error);
            endcase
            if (error) fail($sformatf("access to counter %0d in window %0d failed", k, COUNTER_WINDOW[c]));
            if (round % 1000 == 0) $display("tb_regs: counter round %0d, %0d reads, %0d errors", round, counter_reads, errors);
        end
        traffic = 0;
        repeat (8) @(posedge clk);
        $display("tb_regs: %0d counter reads; increments in the cycle of %0d reads, %0d clears and %0d flushes",
                 counter_reads, cov_read_step, cov_clear_step, cov_flush_step);
        $display("tb_regs: %0d reads with the zero flag set, %0d of a sum still on its way to memory, %0d first accesses after reset",
                 cov_read_zero, cov_read_bypass, cov_reset_read);
        if (counter_reads < COUNT_ROUNDS / 2 || cov_read_step < 100 || cov_clear_step < 50 || cov_flush_step < 10000 ||
            cov_read_zero < 50 || cov_read_bypass < 5 || cov_reset_read < 4) begin
            $display("ERROR: too few counter coincidences");
            errors++;
        end

        $display("tb_regs: %0d accesses, %0d with PSLVERR, %0d checks, %0d errors", accesses, slverr_seen, checks, errors);
        $display("tb_regs: %0d CLOCK_ID writes ignored after the lock, %0d domain reset rises", clock_id_ignored, dom_rises);
        if (slverr_seen < 100 || accesses < ROUNDS || clock_id_ignored < 2 || dom_rises < 5) begin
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
