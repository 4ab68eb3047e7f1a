// Atwater-PTP sync registers

`include "atw_defs.vh"

module atw_sync_regs #(
    parameter NUM_DOMAINS = 4,
    parameter NUM_CNT     = 9,
    parameter CNT_TX_SYNC = 5,
    parameter CNT_TX_FU   = 6
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              reg_valid,
    input  wire                              reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0]        reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0]        reg_wdata,
    output reg  [`ATW_REG_DATA_W-1:0]        reg_rdata,
    output reg                               reg_hit,

    input  wire [NUM_DOMAINS*NUM_CNT-1:0]    count_inc,
    input  wire [NUM_DOMAINS*4-1:0]          tx_sync_count,
    input  wire [NUM_DOMAINS*4-1:0]          tx_fu_count,
    input  wire [NUM_DOMAINS*`ATW_RATE_W-1:0] rate_ratio,
    input  wire [NUM_DOMAINS*32-1:0]         slave_status,
    input  wire [NUM_DOMAINS*32-1:0]         last_seq_status,

    output reg  [NUM_DOMAINS-1:0]            cfg_relay,
    output reg  [NUM_DOMAINS-1:0]            cfg_sample,
    output reg  [NUM_DOMAINS*32-1:0]         cfg_interval,
    output reg  [NUM_DOMAINS*8-1:0]          cfg_log_interval,
    output reg  [NUM_DOMAINS*32-1:0]         cfg_timeout
);

    localparam ND = NUM_DOMAINS;

    // Register offsets inside a domain block
    localparam [6:0] R_CFG             = 7'h00;
    localparam [6:0] R_INTERVAL        = 7'h04;
    localparam [6:0] R_LOG_INTERVAL    = 7'h08;
    localparam [6:0] R_RECEIPT_TIMEOUT = 7'h0C;
    localparam [6:0] R_RATE_RATIO      = 7'h40;
    localparam [6:0] R_SLAVE_PORT      = 7'h44;
    localparam [6:0] R_LAST_SEQ        = 7'h48;


    reg  [31:0]                counter [0:ND*NUM_CNT-1];
    reg  [`ATW_REG_DATA_W-1:0] rdata_next;
    reg                        hit_next;
    wire                       window_hit;
    wire [31:0]                reg_dom;
    wire [6:0]                 reg_offset;

    function automatic [31:0] saturating_add;
        input [31:0] value;
        input [3:0]  amount;
        reg   [32:0] sum;
        begin
            sum = {1'b0, value} + {29'd0, amount};
            saturating_add = sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        end
    endfunction

    assign window_hit = reg_valid && ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_SYNC);
    assign reg_dom    = {29'd0, reg_addr[9:7]};
    assign reg_offset = reg_addr[6:0];

    // Count events, write configuration
    always @(posedge clk) begin : counters
        integer d;
        integer k;

        for (d = 0; d < ND; d = d + 1) begin
            for (k = 0; k < NUM_CNT; k = k + 1) begin
                if (k == CNT_TX_SYNC) begin
                    counter[d*NUM_CNT + k] <= saturating_add(counter[d*NUM_CNT + k], tx_sync_count[d*4 +: 4]);
                end else if (k == CNT_TX_FU) begin
                    counter[d*NUM_CNT + k] <= saturating_add(counter[d*NUM_CNT + k], tx_fu_count[d*4 +: 4]);
                end else if (count_inc[d*NUM_CNT + k]) begin
                    counter[d*NUM_CNT + k] <= saturating_add(counter[d*NUM_CNT + k], 4'd1);
                end
            end
        end

        if (window_hit && reg_write) begin
            for (d = 0; d < ND; d = d + 1) begin
                if (reg_dom == d) begin
                    case (reg_offset)
                        R_CFG: begin
                            cfg_relay[d]  <= reg_wdata[0];
                            cfg_sample[d] <= reg_wdata[1];
                        end
                        R_INTERVAL:        cfg_interval[d*32 +: 32]   <= reg_wdata;
                        R_LOG_INTERVAL:    cfg_log_interval[d*8 +: 8] <= reg_wdata[7:0];
                        R_RECEIPT_TIMEOUT: cfg_timeout[d*32 +: 32]    <= reg_wdata;
                        default: begin
                        end
                    endcase

                    // Clear a counter on any write
                    for (k = 0; k < NUM_CNT; k = k + 1) begin
                        if ({25'd0, reg_offset} == 32'h10 + k*4) begin
                            counter[d*NUM_CNT + k] <= 32'd0;
                        end
                    end
                end
            end
        end

        if (!rst_n) begin
            cfg_relay  <= {ND{1'b1}};
            cfg_sample <= {ND{1'b1}};
            for (d = 0; d < ND; d = d + 1) begin
                cfg_interval[d*32 +: 32]   <= 32'd10000000;
                cfg_log_interval[d*8 +: 8] <= 8'hFD;
                cfg_timeout[d*32 +: 32]    <= 32'd30000000;
            end
            for (k = 0; k < ND*NUM_CNT; k = k + 1) begin
                counter[k] <= 32'd0;
            end
        end
    end

    // Decode reads
    always @(*) begin : read_decode
        integer d;

        rdata_next = {`ATW_REG_DATA_W{1'b0}};
        hit_next   = 1'b0;
        if (window_hit) begin
            for (d = 0; d < ND; d = d + 1) begin
                if (reg_dom == d) begin
                    hit_next = 1'b1;
                    case (reg_offset)
                        R_CFG:             rdata_next = {30'd0, cfg_sample[d], cfg_relay[d]};
                        R_INTERVAL:        rdata_next = cfg_interval[d*32 +: 32];
                        R_LOG_INTERVAL:    rdata_next = {24'd0, cfg_log_interval[d*8 +: 8]};
                        R_RECEIPT_TIMEOUT: rdata_next = cfg_timeout[d*32 +: 32];
                        R_RATE_RATIO:      rdata_next = rate_ratio[d*`ATW_RATE_W +: `ATW_RATE_W];
                        R_SLAVE_PORT:      rdata_next = slave_status[d*32 +: 32];
                        R_LAST_SEQ:        rdata_next = last_seq_status[d*32 +: 32];
                        default: begin
                            if ((reg_offset >= 7'h10) && (reg_offset < 7'h10 + NUM_CNT*4)
                                && (reg_offset[1:0] == 2'b00)) begin
                                rdata_next = counter[d*NUM_CNT + {27'd0, reg_offset[6:2]} - 4];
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
