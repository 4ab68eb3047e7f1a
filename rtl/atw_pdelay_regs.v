// Atwater-PTP peer delay registers

`include "atw_defs.vh"

module atw_pdelay_regs #(
    parameter NUM_PORTS = 4,
    parameter NUM_CNT   = 9
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              reg_valid,
    input  wire                              reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0]        reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0]        reg_wdata,
    output reg  [`ATW_REG_DATA_W-1:0]        reg_rdata,
    output reg                               reg_hit,

    input  wire [NUM_PORTS*NUM_CNT-1:0]      count_inc,
    input  wire [NUM_PORTS*`ATW_IVL_W-1:0]   port_delay,
    input  wire [NUM_PORTS*`ATW_RATE_W-1:0]  port_nrr,
    input  wire [NUM_PORTS*32-1:0]           port_status,

    output reg                               cfg_enable,
    output reg  [31:0]                       cfg_interval,
    output reg  [7:0]                        cfg_log_interval,
    output reg  [31:0]                       cfg_timeout,
    output reg  [7:0]                        cfg_nrr_window,
    output reg  [7:0]                        cfg_allowed_lost,
    output reg  [7:0]                        cfg_multi_limit,
    output reg  [31:0]                       cfg_pause,
    output reg  [31:0]                       cfg_delay_thresh,
    output reg  [31:0]                       cfg_gate,
    output reg  [7:0]                        cfg_gate_limit,
    output wire                              interval_write
);

    localparam NP = NUM_PORTS;
    localparam IW = `ATW_IVL_W;

    // Register offsets inside the window
    localparam [9:0] R_CFG            = 10'h000;
    localparam [9:0] R_INTERVAL       = 10'h004;
    localparam [9:0] R_LOG_INTERVAL   = 10'h008;
    localparam [9:0] R_TIMEOUT        = 10'h00C;
    localparam [9:0] R_NRR_WINDOW     = 10'h010;
    localparam [9:0] R_ALLOWED_LOST   = 10'h014;
    localparam [9:0] R_MULTI_LIMIT    = 10'h018;
    localparam [9:0] R_PAUSE          = 10'h01C;
    localparam [9:0] R_DELAY_THRESH   = 10'h020;
    localparam [9:0] R_GATE           = 10'h024;
    localparam [9:0] R_GATE_LIMIT     = 10'h028;
    localparam [5:0] R_P_DELAY_LO     = 6'h00;
    localparam [5:0] R_P_DELAY_HI     = 6'h04;
    localparam [5:0] R_P_NRR          = 6'h08;
    localparam [5:0] R_P_STATUS       = 6'h0C;


    reg  [31:0]                counter [0:NP*NUM_CNT-1];
    reg  [31:0]                delay_high_reg;
    reg  [`ATW_REG_DATA_W-1:0] rdata_next;
    reg                        hit_next;
    wire                       window_hit;
    wire [31:0]                reg_block;
    wire [31:0]                reg_word;

    function automatic [31:0] saturating_inc;
        input [31:0] value;
        begin
            saturating_inc = value + {31'd0, ~&value};
        end
    endfunction

    assign window_hit = reg_valid && ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_PDELAY);
    assign reg_block  = {28'd0, reg_addr[9:6]} - 32'd4;
    assign reg_word   = {28'd0, reg_addr[5:2]};

    // Restart the request timers when the interval or enable is written
    assign interval_write = window_hit && reg_write
                         && ((reg_addr[9:0] == R_INTERVAL) || (reg_addr[9:0] == R_CFG));

    // Count events, write configuration
    always @(posedge clk) begin : counters
        integer p;
        integer k;

        for (p = 0; p < NP; p = p + 1) begin
            for (k = 0; k < NUM_CNT; k = k + 1) begin
                if (count_inc[p*NUM_CNT + k]) begin
                    counter[p*NUM_CNT + k] <= saturating_inc(counter[p*NUM_CNT + k]);
                end
            end
        end

        // Latch the upper delay word when the lower one is read
        if (window_hit && !reg_write && (reg_addr[9:8] != 2'b00) && (reg_addr[5:0] == R_P_DELAY_LO)) begin
            for (p = 0; p < NP; p = p + 1) begin
                if (reg_block == p) begin
                    delay_high_reg <= port_delay[p*IW + 32 +: 32];
                end
            end
        end

        if (window_hit && reg_write) begin
            case (reg_addr[9:0])
                R_CFG:          cfg_enable       <= reg_wdata[0];
                R_INTERVAL:     cfg_interval     <= reg_wdata;
                R_LOG_INTERVAL: cfg_log_interval <= reg_wdata[7:0];
                R_TIMEOUT:      cfg_timeout      <= reg_wdata;
                R_NRR_WINDOW:   cfg_nrr_window   <= reg_wdata[7:0];
                R_ALLOWED_LOST: cfg_allowed_lost <= reg_wdata[7:0];
                R_MULTI_LIMIT:  cfg_multi_limit  <= reg_wdata[7:0];
                R_PAUSE:        cfg_pause        <= reg_wdata;
                R_DELAY_THRESH: cfg_delay_thresh <= reg_wdata;
                R_GATE:         cfg_gate         <= reg_wdata;
                R_GATE_LIMIT:   cfg_gate_limit   <= reg_wdata[7:0];
                default: begin
                end
            endcase

            // Clear a counter on any write
            for (p = 0; p < NP; p = p + 1) begin
                for (k = 0; k < NUM_CNT; k = k + 1) begin
                    if ((reg_addr[9:8] != 2'b00) && (reg_block == p) && (reg_word == k + 4)) begin
                        counter[p*NUM_CNT + k] <= 32'd0;
                    end
                end
            end
        end

        if (!rst_n) begin
            cfg_enable       <= 1'b1;
            cfg_interval     <= 32'd80000000;
            cfg_log_interval <= 8'd0;
            cfg_timeout      <= 32'd40000000;
            cfg_nrr_window   <= 8'd4;
            cfg_allowed_lost <= 8'd9;
            cfg_multi_limit  <= 8'd3;
            cfg_pause        <= 32'd4000000000;
            cfg_delay_thresh <= 32'd800;
            cfg_gate         <= 32'd100;
            cfg_gate_limit   <= 8'd4;
            delay_high_reg   <= 32'd0;
            for (p = 0; p < NP*NUM_CNT; p = p + 1) begin
                counter[p] <= 32'd0;
            end
        end
    end

    // Decode reads
    always @(*) begin : read_decode
        integer p;

        rdata_next = {`ATW_REG_DATA_W{1'b0}};
        hit_next   = 1'b0;
        if (window_hit) begin
            hit_next = 1'b1;
            case (reg_addr[9:0])
                R_CFG:          rdata_next = {31'd0, cfg_enable};
                R_INTERVAL:     rdata_next = cfg_interval;
                R_LOG_INTERVAL: rdata_next = {24'd0, cfg_log_interval};
                R_TIMEOUT:      rdata_next = cfg_timeout;
                R_NRR_WINDOW:   rdata_next = {24'd0, cfg_nrr_window};
                R_ALLOWED_LOST: rdata_next = {24'd0, cfg_allowed_lost};
                R_MULTI_LIMIT:  rdata_next = {24'd0, cfg_multi_limit};
                R_PAUSE:        rdata_next = cfg_pause;
                R_DELAY_THRESH: rdata_next = cfg_delay_thresh;
                R_GATE:         rdata_next = cfg_gate;
                R_GATE_LIMIT:   rdata_next = {24'd0, cfg_gate_limit};
                default:        hit_next   = 1'b0;
            endcase
            for (p = 0; p < NP; p = p + 1) begin
                if ((reg_addr[9:8] != 2'b00) && (reg_block == p)) begin
                    hit_next = 1'b1;
                    case (reg_addr[5:0])
                        R_P_DELAY_LO: rdata_next = port_delay[p*IW +: 32];
                        R_P_DELAY_HI: rdata_next = delay_high_reg;
                        R_P_NRR:      rdata_next = port_nrr[p*`ATW_RATE_W +: `ATW_RATE_W];
                        R_P_STATUS:   rdata_next = port_status[p*32 +: 32];
                        default: begin
                            if ((reg_word >= 4) && (reg_word < NUM_CNT + 4) && (reg_addr[1:0] == 2'b00)) begin
                                rdata_next = counter[p*NUM_CNT + reg_word - 4];
                            end else begin
                                hit_next = 1'b0;
                            end
                        end
                    endcase
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            reg_rdata <= {`ATW_REG_DATA_W{1'b0}};
            reg_hit   <= 1'b0;
        end else begin
            reg_rdata <= rdata_next;
            reg_hit   <= hit_next;
        end
    end

endmodule
