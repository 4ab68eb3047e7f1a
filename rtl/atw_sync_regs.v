// Atwater-PTP sync registers

`include "atw_defs.vh"

module atw_sync_regs #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4,
    parameter NUM_CNT     = 10,
    parameter CNT_TX_SYNC = 5,
    parameter CNT_TX_FU   = 6
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire [    NUM_DOMAINS*NUM_CNT-1:0] count_inc,
    input wire [          NUM_DOMAINS*4-1:0] tx_sync_count,
    input wire [          NUM_DOMAINS*4-1:0] tx_fu_count,
    input wire [NUM_DOMAINS*`ATW_RATE_W-1:0] rate_ratio,
    input wire [         NUM_DOMAINS*32-1:0] slave_status,
    input wire [         NUM_DOMAINS*32-1:0] last_seq_status,
    input wire [  NUM_DOMAINS*NUM_PORTS-1:0] one_step_oper,

    output wire [   NUM_DOMAINS-1:0] cfg_relay,
    output wire [   NUM_DOMAINS-1:0] cfg_sample,
    output wire [NUM_DOMAINS*32-1:0] cfg_interval,
    output wire [ NUM_DOMAINS*8-1:0] cfg_log_interval,
    output wire [NUM_DOMAINS*32-1:0] cfg_timeout,
    output wire [     NUM_PORTS-1:0] cfg_one_step_tx,
    output wire [     NUM_PORTS-1:0] cfg_one_step_rx
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NCT = NUM_DOMAINS * NUM_CNT;
    localparam STEP_W = 4;
    localparam INDEX_W = (NCT > 1) ? $clog2(NCT) : 1;

    // Mark the transmit counters of every domain
    function automatic [NCT-1:0] transmit_counters;
        input integer domains;
        integer d;
        begin
            transmit_counters = {NCT{1'b0}};
            for (d = 0; d < domains; d = d + 1) begin
                transmit_counters[d*NUM_CNT+CNT_TX_SYNC] = 1'b1;
                transmit_counters[d*NUM_CNT+CNT_TX_FU]   = 1'b1;
            end
        end
    endfunction

    localparam [NCT-1:0] WIDE = transmit_counters(NUM_DOMAINS);

    // Register offsets inside a domain block
    localparam [6:0] R_CFG = 7'h00;
    localparam [6:0] R_INTERVAL = 7'h04;
    localparam [6:0] R_LOG_INTERVAL = 7'h08;
    localparam [6:0] R_RECEIPT_TIMEOUT = 7'h0C;
    localparam [6:0] R_COUNTER0 = 7'h10;
    localparam [6:0] R_RATE_RATIO = 7'h40;
    localparam [6:0] R_SLAVE_PORT = 7'h44;
    localparam [6:0] R_LAST_SEQ = 7'h48;
    localparam [6:0] R_ONE_STEP_OPER = 7'h4C;

    // Port settings after the domain blocks
    localparam [9:0] R_ONE_STEP_CFG = 10'h200;
    localparam ONE_STEP_RX_LSB = 8;

    // Reset values
    localparam [31:0] INTERVAL_RESET = 32'd10000000;
    localparam [7:0] LOG_INTERVAL_RESET = 8'hFD;
    localparam [31:0] TIMEOUT_RESET = 32'd30000000;

    reg  [        ND-1:0] relay_reg;
    reg  [        ND-1:0] relay_next;
    reg  [        ND-1:0] sample_reg;
    reg  [        ND-1:0] sample_next;
    reg  [     ND*32-1:0] interval_reg;
    reg  [     ND*32-1:0] interval_next;
    reg  [      ND*8-1:0] log_interval_reg;
    reg  [      ND*8-1:0] log_interval_next;
    reg  [     ND*32-1:0] timeout_reg;
    reg  [     ND*32-1:0] timeout_next;
    reg  [        NP-1:0] one_step_tx_reg;
    reg  [        NP-1:0] one_step_tx_next;
    reg  [        NP-1:0] one_step_rx_reg;
    reg  [        NP-1:0] one_step_rx_next;
    reg  [NCT*STEP_W-1:0] counter_step;
    reg  [          31:0] rdata_reg;
    reg  [          31:0] rdata_next;
    reg                   hit_reg;
    reg                   hit_next;

    wire                  window_hit;
    wire                  port_cfg_hit;
    wire [          31:0] reg_dom;
    wire [           6:0] reg_offset;
    wire                  counter_hit;
    wire [   INDEX_W-1:0] counter_index;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [          31:0] counter_number;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [          31:0] counter_rdata;

    assign window_hit   = reg_valid && ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_SYNC);
    assign port_cfg_hit = window_hit && (reg_addr[9:0] == R_ONE_STEP_CFG);
    assign reg_dom      = {29'd0, reg_addr[9:7]};
    assign reg_offset   = reg_addr[6:0];

    // Write settings
    always @(*) begin : config_next
        integer d;

        relay_next        = relay_reg;
        sample_next       = sample_reg;
        interval_next     = interval_reg;
        log_interval_next = log_interval_reg;
        timeout_next      = timeout_reg;
        one_step_tx_next  = one_step_tx_reg;
        one_step_rx_next  = one_step_rx_reg;

        if (window_hit && reg_write) begin
            for (d = 0; d < ND; d = d + 1) begin
                if (reg_dom == d) begin
                    case (reg_offset)
                        R_CFG: begin
                            relay_next[d]  = reg_wdata[0];
                            sample_next[d] = reg_wdata[1];
                        end
                        R_INTERVAL:        interval_next[d*32+:32] = reg_wdata;
                        R_LOG_INTERVAL:    log_interval_next[d*8+:8] = reg_wdata[7:0];
                        R_RECEIPT_TIMEOUT: timeout_next[d*32+:32] = reg_wdata;
                        default: begin
                        end
                    endcase
                end
            end
        end

        if (port_cfg_hit && reg_write) begin
            one_step_tx_next = reg_wdata[NP-1:0];
            one_step_rx_next = reg_wdata[ONE_STEP_RX_LSB+:NP];
        end
    end

    // Gather the counter steps, the transmit counters take one step per port
    always @(*) begin : counter_steps
        integer d;
        integer k;

        for (d = 0; d < ND; d = d + 1) begin
            for (k = 0; k < NUM_CNT; k = k + 1) begin
                if (k == CNT_TX_SYNC) begin
                    counter_step[(d*NUM_CNT+k)*STEP_W+:STEP_W] = tx_sync_count[d*4+:4];
                end else if (k == CNT_TX_FU) begin
                    counter_step[(d*NUM_CNT+k)*STEP_W+:STEP_W] = tx_fu_count[d*4+:4];
                end else begin
                    counter_step[(d*NUM_CNT+k)*STEP_W+:STEP_W] = {3'd0, count_inc[d*NUM_CNT+k]};
                end
            end
        end
    end

    // Count in the counter store, any write clears a counter
    assign counter_hit = window_hit && !port_cfg_hit && (reg_dom < ND) && (reg_offset >= R_COUNTER0) &&
        (reg_offset < R_COUNTER0 + NUM_CNT * 4) && (reg_offset[1:0] == 2'b00);
    assign counter_number = reg_dom * NUM_CNT + {27'd0, reg_offset[6:2]} - 32'd4;
    assign counter_index = counter_number[INDEX_W-1:0];

    atw_count_store #(
        .NUM_COUNTERS(NCT),
        .STEP_W      (STEP_W),
        .MAX_STEP    (NP),
        .WIDE        (WIDE)
    ) u_counters (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc      (counter_step),
        .cmd_read (counter_hit && !reg_write),
        .cmd_clear(counter_hit && reg_write),
        .cmd_index(counter_index),
        .rd_data  (counter_rdata)
    );

    // Decode reads
    always @(*) begin : read_decode
        integer d;

        rdata_next = 32'd0;
        hit_next   = 1'b0;
        if (port_cfg_hit) begin
            hit_next                        = 1'b1;
            rdata_next[NP-1:0]              = one_step_tx_reg;
            rdata_next[ONE_STEP_RX_LSB+:NP] = one_step_rx_reg;
        end else if (window_hit) begin
            for (d = 0; d < ND; d = d + 1) begin
                if (reg_dom == d) begin
                    hit_next = 1'b1;
                    case (reg_offset)
                        R_CFG:             rdata_next = {30'd0, sample_reg[d], relay_reg[d]};
                        R_INTERVAL:        rdata_next = interval_reg[d*32+:32];
                        R_LOG_INTERVAL:    rdata_next = {24'd0, log_interval_reg[d*8+:8]};
                        R_RECEIPT_TIMEOUT: rdata_next = timeout_reg[d*32+:32];
                        R_RATE_RATIO:      rdata_next = rate_ratio[d*`ATW_RATE_W+:`ATW_RATE_W];
                        R_SLAVE_PORT:      rdata_next = slave_status[d*32+:32];
                        R_LAST_SEQ:        rdata_next = last_seq_status[d*32+:32];
                        R_ONE_STEP_OPER:   rdata_next[NP-1:0] = one_step_oper[d*NP+:NP];
                        default:           hit_next = counter_hit;
                    endcase
                end
            end
        end
    end

    always @(posedge clk) begin : regs
        integer d;

        if (!rst_n) begin
            relay_reg       <= {ND{1'b1}};
            sample_reg      <= {ND{1'b1}};
            one_step_tx_reg <= {NP{1'b0}};
            one_step_rx_reg <= {NP{1'b0}};
            rdata_reg       <= 32'd0;
            hit_reg         <= 1'b0;
            for (d = 0; d < ND; d = d + 1) begin
                interval_reg[d*32+:32]   <= INTERVAL_RESET;
                log_interval_reg[d*8+:8] <= LOG_INTERVAL_RESET;
                timeout_reg[d*32+:32]    <= TIMEOUT_RESET;
            end
        end else begin
            relay_reg        <= relay_next;
            sample_reg       <= sample_next;
            interval_reg     <= interval_next;
            log_interval_reg <= log_interval_next;
            timeout_reg      <= timeout_next;
            one_step_tx_reg  <= one_step_tx_next;
            one_step_rx_reg  <= one_step_rx_next;
            rdata_reg        <= rdata_next;
            hit_reg          <= hit_next;
        end
    end

    assign reg_rdata        = rdata_reg | counter_rdata;
    assign reg_hit          = hit_reg;
    assign cfg_relay        = relay_reg;
    assign cfg_sample       = sample_reg;
    assign cfg_interval     = interval_reg;
    assign cfg_log_interval = log_interval_reg;
    assign cfg_timeout      = timeout_reg;
    assign cfg_one_step_tx  = one_step_tx_reg;
    assign cfg_one_step_rx  = one_step_rx_reg;

endmodule
