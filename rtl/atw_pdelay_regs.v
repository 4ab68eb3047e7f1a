// Atwater-PTP peer delay registers

`include "atw_defs.vh"

module atw_pdelay_regs #(
    parameter NUM_PORTS = 4,
    parameter NUM_CNT   = 10
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire [    NUM_PORTS*NUM_CNT-1:0] count_inc,
    input wire [ NUM_PORTS*`ATW_IVL_W-1:0] port_delay,
    input wire [NUM_PORTS*`ATW_RATE_W-1:0] port_nrr,
    input wire [         NUM_PORTS*32-1:0] port_status,

    output wire                 cfg_enable,
    output wire [         31:0] cfg_interval,
    output wire [          7:0] cfg_log_interval,
    output wire [         31:0] cfg_timeout,
    output wire [          7:0] cfg_nrr_window,
    output wire [          7:0] cfg_allowed_lost,
    output wire [          7:0] cfg_multi_limit,
    output wire [         31:0] cfg_pause,
    output wire [         31:0] cfg_delay_thresh,
    output wire [         31:0] cfg_gate,
    output wire [          7:0] cfg_gate_limit,
    output wire                 cfg_select_min,
    output wire [          2:0] cfg_select_window,
    output wire [NUM_PORTS-1:0] cfg_one_step,
    output wire                 interval_write,
    output wire                 disable_write,
    output wire                 select_write
);

    localparam NP = NUM_PORTS;
    localparam IW = `ATW_IVL_W;
    localparam CNT_BASE = 4;
    localparam INDEX_W = $clog2(NUM_PORTS * NUM_CNT);
    localparam [INDEX_W-1:0] INDEX_STRIDE = NUM_CNT;
    localparam [INDEX_W-1:0] INDEX_BASE = CNT_BASE;

    // Global offsets
    localparam [9:0] R_CFG = 10'h000;
    localparam [9:0] R_INTERVAL = 10'h004;
    localparam [9:0] R_LOG_INTERVAL = 10'h008;
    localparam [9:0] R_TIMEOUT = 10'h00C;
    localparam [9:0] R_NRR_WINDOW = 10'h010;
    localparam [9:0] R_ALLOWED_LOST = 10'h014;
    localparam [9:0] R_MULTI_LIMIT = 10'h018;
    localparam [9:0] R_PAUSE = 10'h01C;
    localparam [9:0] R_DELAY_THRESH = 10'h020;
    localparam [9:0] R_GATE = 10'h024;
    localparam [9:0] R_GATE_LIMIT = 10'h028;
    localparam [9:0] R_SELECT = 10'h02C;

    // Port offsets
    localparam [5:0] R_P_DELAY_LO = 6'h00;
    localparam [5:0] R_P_DELAY_HI = 6'h04;
    localparam [5:0] R_P_NRR = 6'h08;
    localparam [5:0] R_P_STATUS = 6'h0C;
    localparam [5:0] R_P_PORT_CFG = 6'h38;

    reg                        enable_reg;
    reg                        enable_next;
    reg  [               31:0] interval_reg;
    reg  [               31:0] interval_next;
    reg  [                7:0] log_interval_reg;
    reg  [                7:0] log_interval_next;
    reg  [               31:0] timeout_reg;
    reg  [               31:0] timeout_next;
    reg  [                7:0] nrr_window_reg;
    reg  [                7:0] nrr_window_next;
    reg  [                7:0] allowed_lost_reg;
    reg  [                7:0] allowed_lost_next;
    reg  [                7:0] multi_limit_reg;
    reg  [                7:0] multi_limit_next;
    reg  [               31:0] pause_reg;
    reg  [               31:0] pause_next;
    reg  [               31:0] delay_thresh_reg;
    reg  [               31:0] delay_thresh_next;
    reg  [               31:0] gate_reg;
    reg  [               31:0] gate_next;
    reg  [                7:0] gate_limit_reg;
    reg  [                7:0] gate_limit_next;
    reg                        select_min_reg;
    reg                        select_min_next;
    reg  [                2:0] select_window_reg;
    reg  [                2:0] select_window_next;
    reg  [             NP-1:0] one_step_reg;
    reg  [             NP-1:0] one_step_next;
    reg  [               31:0] delay_high_reg;
    reg  [               31:0] delay_high_next;
    reg  [`ATW_REG_DATA_W-1:0] rdata_reg;
    reg  [`ATW_REG_DATA_W-1:0] rdata_next;
    reg                        hit_reg;
    reg                        hit_next;

    wire                       window_hit;
    wire                       global_hit;
    wire                       port_space;
    wire [               31:0] port_block;
    wire [               31:0] port_word;
    wire                       global_write;
    wire                       counter_hit;
    wire [        INDEX_W-1:0] counter_index;
    wire [               31:0] counter_rdata;

    // Decode the window
    assign window_hit = reg_valid && ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_PDELAY);
    assign port_space = (reg_addr[9:8] != 2'b00);
    assign global_hit = window_hit && !port_space;
    assign port_block = {28'd0, reg_addr[9:6]} - 32'd4;
    assign port_word = {28'd0, reg_addr[5:2]};
    assign global_write = global_hit && reg_write;

    // Restart the request timers when the interval or enable is written
    assign interval_write = global_write && ((reg_addr[9:0] == R_INTERVAL) || (reg_addr[9:0] == R_CFG));
    assign select_write = global_write && (reg_addr[9:0] == R_SELECT);

    // Flag a write that clears ENABLE in the cycle before it takes effect
    assign disable_write = global_write && (reg_addr[9:0] == R_CFG) && !reg_wdata[0];

    // Write configuration
    always @(*) begin : config_next
        integer p;

        enable_next        = enable_reg;
        interval_next      = interval_reg;
        log_interval_next  = log_interval_reg;
        timeout_next       = timeout_reg;
        nrr_window_next    = nrr_window_reg;
        allowed_lost_next  = allowed_lost_reg;
        multi_limit_next   = multi_limit_reg;
        pause_next         = pause_reg;
        delay_thresh_next  = delay_thresh_reg;
        gate_next          = gate_reg;
        gate_limit_next    = gate_limit_reg;
        select_min_next    = select_min_reg;
        select_window_next = select_window_reg;
        one_step_next      = one_step_reg;

        if (global_write) begin
            case (reg_addr[9:0])
                R_CFG:          enable_next = reg_wdata[0];
                R_INTERVAL:     interval_next = reg_wdata;
                R_LOG_INTERVAL: log_interval_next = reg_wdata[7:0];
                R_TIMEOUT:      timeout_next = reg_wdata;
                R_NRR_WINDOW:   nrr_window_next = reg_wdata[7:0];
                R_ALLOWED_LOST: allowed_lost_next = reg_wdata[7:0];
                R_MULTI_LIMIT:  multi_limit_next = reg_wdata[7:0];
                R_PAUSE:        pause_next = reg_wdata;
                R_DELAY_THRESH: delay_thresh_next = reg_wdata;
                R_GATE:         gate_next = reg_wdata;
                R_GATE_LIMIT:   gate_limit_next = reg_wdata[7:0];
                R_SELECT: begin
                    select_min_next    = reg_wdata[0];
                    select_window_next = reg_wdata[10:8];
                end
                default: begin
                end
            endcase
        end

        for (p = 0; p < NP; p = p + 1) begin
            if (window_hit && reg_write && port_space && (port_block == p)
                && (reg_addr[5:0] == R_P_PORT_CFG)) begin
                one_step_next[p] = reg_wdata[0];
            end
        end
    end

    // Count events in the counter store, any write clears a counter
    assign counter_hit = window_hit && port_space && (port_block < NP) && (reg_addr[1:0] == 2'b00) &&
        (port_word >= CNT_BASE) && (port_word < NUM_CNT + CNT_BASE);
    assign counter_index = port_block[INDEX_W-1:0] * INDEX_STRIDE + port_word[INDEX_W-1:0] - INDEX_BASE;

    atw_count_store #(
        .NUM_COUNTERS(NP * NUM_CNT)
    ) u_counters (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc      (count_inc),
        .cmd_read (counter_hit && !reg_write),
        .cmd_clear(counter_hit && reg_write),
        .cmd_index(counter_index),
        .rd_data  (counter_rdata)
    );

    // Latch the upper delay word when the lower one is read
    always @(*) begin : delay_latch
        integer p;

        delay_high_next = delay_high_reg;
        if (window_hit && !reg_write && port_space && (reg_addr[5:0] == R_P_DELAY_LO)) begin
            for (p = 0; p < NP; p = p + 1) begin
                if (port_block == p) begin
                    delay_high_next = port_delay[p*IW+32+:32];
                end
            end
        end
    end

    // Decode reads
    always @(*) begin : read_decode
        integer p;

        rdata_next = {`ATW_REG_DATA_W{1'b0}};
        hit_next   = 1'b0;
        if (global_hit) begin
            hit_next = 1'b1;
            case (reg_addr[9:0])
                R_CFG:          rdata_next = {31'd0, enable_reg};
                R_INTERVAL:     rdata_next = interval_reg;
                R_LOG_INTERVAL: rdata_next = {24'd0, log_interval_reg};
                R_TIMEOUT:      rdata_next = timeout_reg;
                R_NRR_WINDOW:   rdata_next = {24'd0, nrr_window_reg};
                R_ALLOWED_LOST: rdata_next = {24'd0, allowed_lost_reg};
                R_MULTI_LIMIT:  rdata_next = {24'd0, multi_limit_reg};
                R_PAUSE:        rdata_next = pause_reg;
                R_DELAY_THRESH: rdata_next = delay_thresh_reg;
                R_GATE:         rdata_next = gate_reg;
                R_GATE_LIMIT:   rdata_next = {24'd0, gate_limit_reg};
                R_SELECT:       rdata_next = {21'd0, select_window_reg, 7'd0, select_min_reg};
                default:        hit_next = 1'b0;
            endcase
        end
        for (p = 0; p < NP; p = p + 1) begin
            if (window_hit && port_space && (port_block == p)) begin
                hit_next = 1'b1;
                case (reg_addr[5:0])
                    R_P_DELAY_LO: rdata_next = port_delay[p*IW+:32];
                    R_P_DELAY_HI: rdata_next = delay_high_reg;
                    R_P_NRR:      rdata_next = port_nrr[p*`ATW_RATE_W+:`ATW_RATE_W];
                    R_P_STATUS:   rdata_next = port_status[p*32+:32];
                    R_P_PORT_CFG: rdata_next = {31'd0, one_step_reg[p]};
                    default: begin
                        hit_next = counter_hit;
                    end
                endcase
            end
        end
    end

    always @(posedge clk) begin : registers
        if (!rst_n) begin
            enable_reg        <= 1'b1;
            interval_reg      <= 32'd80000000;
            log_interval_reg  <= 8'd0;
            timeout_reg       <= 32'd40000000;
            nrr_window_reg    <= 8'd4;
            allowed_lost_reg  <= 8'd9;
            multi_limit_reg   <= 8'd3;
            pause_reg         <= 32'd4000000000;
            delay_thresh_reg  <= 32'd800;
            gate_reg          <= 32'd100;
            gate_limit_reg    <= 8'd4;
            select_min_reg    <= 1'b0;
            select_window_reg <= 3'd1;
            one_step_reg      <= {NP{1'b0}};
            delay_high_reg    <= 32'd0;
            rdata_reg         <= {`ATW_REG_DATA_W{1'b0}};
            hit_reg           <= 1'b0;
        end else begin
            enable_reg        <= enable_next;
            interval_reg      <= interval_next;
            log_interval_reg  <= log_interval_next;
            timeout_reg       <= timeout_next;
            nrr_window_reg    <= nrr_window_next;
            allowed_lost_reg  <= allowed_lost_next;
            multi_limit_reg   <= multi_limit_next;
            pause_reg         <= pause_next;
            delay_thresh_reg  <= delay_thresh_next;
            gate_reg          <= gate_next;
            gate_limit_reg    <= gate_limit_next;
            select_min_reg    <= select_min_next;
            select_window_reg <= select_window_next;
            one_step_reg      <= one_step_next;
            delay_high_reg    <= delay_high_next;
            rdata_reg         <= rdata_next;
            hit_reg           <= hit_next;
        end
    end

    assign reg_rdata         = rdata_reg | counter_rdata;
    assign reg_hit           = hit_reg;
    assign cfg_enable        = enable_reg;
    assign cfg_interval      = interval_reg;
    assign cfg_log_interval  = log_interval_reg;
    assign cfg_timeout       = timeout_reg;
    assign cfg_nrr_window    = nrr_window_reg;
    assign cfg_allowed_lost  = allowed_lost_reg;
    assign cfg_multi_limit   = multi_limit_reg;
    assign cfg_pause         = pause_reg;
    assign cfg_delay_thresh  = delay_thresh_reg;
    assign cfg_gate          = gate_reg;
    assign cfg_gate_limit    = gate_limit_reg;
    assign cfg_select_min    = select_min_reg;
    assign cfg_select_window = select_window_reg;
    assign cfg_one_step      = one_step_reg;

endmodule
