// BMCA registers and counters

`include "atw_defs.vh"

module atw_bmca_regs #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire clk,
    input wire rst_n,

    // Register bus
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output reg                        reg_hit,

    // Configuration per domain
    output reg [            NUM_DOMAINS-1:0] cfg_gm,
    output reg [            NUM_DOMAINS-1:0] cfg_sig_enable,
    output reg [            NUM_DOMAINS-1:0] cfg_auto,
    output reg [            NUM_DOMAINS-1:0] cfg_sig_required,
    output reg [          NUM_DOMAINS*8-1:0] cfg_priority1,
    output reg [          NUM_DOMAINS*8-1:0] cfg_priority2,
    output reg [         NUM_DOMAINS*32-1:0] cfg_quality,
    output reg [NUM_DOMAINS*NUM_PORTS*2-1:0] cfg_port_role,
    output reg [         NUM_DOMAINS*32-1:0] cfg_ann_interval,
    output reg [          NUM_DOMAINS*8-1:0] cfg_ann_log_interval,
    output reg [         NUM_DOMAINS*32-1:0] cfg_ann_timeout,
    output reg [         NUM_DOMAINS*16-1:0] cfg_steps_limit,
    output reg [         NUM_DOMAINS*32-1:0] cfg_time_source,
    output reg [         NUM_DOMAINS*32-1:0] cfg_sig_interval,
    output reg [          NUM_DOMAINS*8-1:0] cfg_sig_log_interval,
    output reg [         NUM_DOMAINS*32-1:0] cfg_sig_timeout,

    // Status per domain
    input wire [NUM_DOMAINS*NUM_PORTS*2-1:0] role,
    input wire [         NUM_DOMAINS*32-1:0] gm_info,
    input wire [         NUM_DOMAINS*32-1:0] gm_quality,
    input wire [         NUM_DOMAINS*64-1:0] gm_id,
    input wire [         NUM_DOMAINS*16-1:0] gm_steps,
    input wire [         NUM_DOMAINS*32-1:0] gm_time_source,
    input wire [         NUM_DOMAINS*32-1:0] nbr_status,

    // One increment bit per counter and domain
    input wire [NUM_DOMAINS*8-1:0] count_inc
);

    localparam ND = NUM_DOMAINS;
    localparam NP = NUM_PORTS;
    localparam DW = `ATW_REG_DATA_W;
    localparam NUM_COUNTERS = 8;
    localparam [2:0] ND_LIMIT = ND[2:0];
    localparam INDEX_W = $clog2(ND * NUM_COUNTERS);

    // Word offsets inside a domain block
    localparam [4:0] W_BMCA_CFG = 5'h00;
    localparam [4:0] W_PRIORITY = 5'h01;
    localparam [4:0] W_CLOCK_QUALITY = 5'h02;
    localparam [4:0] W_PORT_ROLE = 5'h03;
    localparam [4:0] W_ANN_INTERVAL = 5'h04;
    localparam [4:0] W_ANN_LOG_INTERVAL = 5'h05;
    localparam [4:0] W_ANN_TIMEOUT = 5'h06;
    localparam [4:0] W_STEPS_LIMIT = 5'h07;
    localparam [4:0] W_TIME_SOURCE = 5'h08;
    localparam [4:0] W_SIG_INTERVAL = 5'h09;
    localparam [4:0] W_SIG_LOG_INTERVAL = 5'h0A;
    localparam [4:0] W_ROLE_STATUS = 5'h0B;
    localparam [4:0] W_GM_INFO = 5'h0C;
    localparam [4:0] W_GM_QUALITY = 5'h0D;
    localparam [4:0] W_GM_ID_LO = 5'h0E;
    localparam [4:0] W_GM_ID_HI = 5'h0F;
    localparam [4:0] W_GM_STEPS = 5'h10;
    localparam [4:0] W_GM_TIME_SOURCE = 5'h11;
    localparam [4:0] W_NBR_STATUS = 5'h12;
    localparam [4:0] W_SIG_TIMEOUT = 5'h13;
    localparam [4:0] W_COUNTER0 = 5'h18;

    // Reset values
    localparam [31:0] RESET_PRIORITY = 32'h0000_F8F8;
    localparam [31:0] RESET_QUALITY = 32'hF8FE_4100;
    localparam [31:0] RESET_INTERVAL = 32'd80_000_000;
    localparam [31:0] RESET_TIMEOUT = 32'd240_000_000;
    localparam [15:0] RESET_STEPS_LIMIT = 16'd255;
    localparam [31:0] RESET_TIME_SOURCE = 32'h08A0_0025;
    localparam [31:0] RESET_SIG_TIMEOUT = 32'd720_000_000;

    wire                  in_window;
    wire    [        1:0] reg_dom;
    wire    [        4:0] reg_word;
    wire                  decoded;
    reg                   word_known;
    reg                   hit_next;
    reg     [     DW-1:0] rdata_next;
    reg     [     DW-1:0] rdata_reg;

    wire                  counter_hit;
    wire    [INDEX_W-1:0] counter_index;
    /* verilator lint_off UNUSEDSIGNAL */
    wire    [        4:0] counter_number;
    /* verilator lint_on UNUSEDSIGNAL */
    wire    [     DW-1:0] counter_rdata;
    reg     [  ND*32-1:0] id_high_reg;
    reg     [  ND*32-1:0] id_high_next;

    reg     [     ND-1:0] cfg_gm_next;
    reg     [     ND-1:0] cfg_sig_enable_next;
    reg     [     ND-1:0] cfg_auto_next;
    reg     [     ND-1:0] cfg_sig_required_next;
    reg     [   ND*8-1:0] cfg_priority1_next;
    reg     [   ND*8-1:0] cfg_priority2_next;
    reg     [  ND*32-1:0] cfg_quality_next;
    reg     [ND*NP*2-1:0] cfg_port_role_next;
    reg     [  ND*32-1:0] cfg_ann_interval_next;
    reg     [   ND*8-1:0] cfg_ann_log_interval_next;
    reg     [  ND*32-1:0] cfg_ann_timeout_next;
    reg     [  ND*16-1:0] cfg_steps_limit_next;
    reg     [  ND*32-1:0] cfg_time_source_next;
    reg     [  ND*32-1:0] cfg_sig_interval_next;
    reg     [   ND*8-1:0] cfg_sig_log_interval_next;
    reg     [  ND*32-1:0] cfg_sig_timeout_next;

    integer               d;

    // Decode the BMCA window
    assign in_window = ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_BMCA);
    assign reg_dom = reg_addr[8:7];
    assign reg_word = reg_addr[6:2];
    assign decoded = reg_valid && in_window && !reg_addr[9] && (reg_addr[1:0] == 2'b00) &&
                     ({1'b0, reg_dom} < ND_LIMIT) && word_known;

    always @(*) begin
        word_known = (reg_word <= W_SIG_TIMEOUT) || (reg_word >= W_COUNTER0);
    end

    // Read mux
    always @(*) begin
        rdata_next = {DW{1'b0}};
        hit_next   = decoded;
        for (d = 0; d < ND; d = d + 1) begin
            if (decoded && !reg_write && (reg_dom == d[1:0])) begin
                case (reg_word)
                    W_BMCA_CFG:
                    rdata_next = {
                        28'd0, cfg_sig_required[d], cfg_auto[d], cfg_sig_enable[d], cfg_gm[d]
                    };
                    W_PRIORITY: rdata_next = {16'd0, cfg_priority2[d*8+:8], cfg_priority1[d*8+:8]};
                    W_CLOCK_QUALITY: rdata_next = cfg_quality[d*32+:32];
                    W_PORT_ROLE: rdata_next = {{(32 - 2 * NP) {1'b0}}, cfg_port_role[d*NP*2+:NP*2]};
                    W_ANN_INTERVAL: rdata_next = cfg_ann_interval[d*32+:32];
                    W_ANN_LOG_INTERVAL: rdata_next = {24'd0, cfg_ann_log_interval[d*8+:8]};
                    W_ANN_TIMEOUT: rdata_next = cfg_ann_timeout[d*32+:32];
                    W_STEPS_LIMIT: rdata_next = {16'd0, cfg_steps_limit[d*16+:16]};
                    W_TIME_SOURCE: rdata_next = cfg_time_source[d*32+:32];
                    W_SIG_INTERVAL: rdata_next = cfg_sig_interval[d*32+:32];
                    W_SIG_LOG_INTERVAL: rdata_next = {24'd0, cfg_sig_log_interval[d*8+:8]};
                    W_ROLE_STATUS: rdata_next = {{(32 - 2 * NP) {1'b0}}, role[d*NP*2+:NP*2]};
                    W_GM_INFO: rdata_next = gm_info[d*32+:32];
                    W_GM_QUALITY: rdata_next = gm_quality[d*32+:32];
                    W_GM_ID_LO: rdata_next = gm_id[d*64+:32];
                    W_GM_ID_HI: rdata_next = id_high_reg[d*32+:32];
                    W_GM_STEPS: rdata_next = {16'd0, gm_steps[d*16+:16]};
                    W_GM_TIME_SOURCE: rdata_next = gm_time_source[d*32+:32];
                    W_NBR_STATUS: rdata_next = nbr_status[d*32+:32];
                    W_SIG_TIMEOUT: rdata_next = cfg_sig_timeout[d*32+:32];
                    default: ;
                endcase
            end
        end
    end

    // Configuration writes
    always @(*) begin
        cfg_gm_next               = cfg_gm;
        cfg_sig_enable_next       = cfg_sig_enable;
        cfg_auto_next             = cfg_auto;
        cfg_sig_required_next     = cfg_sig_required;
        cfg_priority1_next        = cfg_priority1;
        cfg_priority2_next        = cfg_priority2;
        cfg_quality_next          = cfg_quality;
        cfg_port_role_next        = cfg_port_role;
        cfg_ann_interval_next     = cfg_ann_interval;
        cfg_ann_log_interval_next = cfg_ann_log_interval;
        cfg_ann_timeout_next      = cfg_ann_timeout;
        cfg_steps_limit_next      = cfg_steps_limit;
        cfg_time_source_next      = cfg_time_source;
        cfg_sig_interval_next     = cfg_sig_interval;
        cfg_sig_log_interval_next = cfg_sig_log_interval;
        cfg_sig_timeout_next      = cfg_sig_timeout;
        id_high_next              = id_high_reg;
        for (d = 0; d < ND; d = d + 1) begin
            if (decoded && reg_write && (reg_dom == d[1:0])) begin
                case (reg_word)
                    W_BMCA_CFG: begin
                        cfg_gm_next[d]           = reg_wdata[0];
                        cfg_sig_enable_next[d]   = reg_wdata[1];
                        cfg_auto_next[d]         = reg_wdata[2];
                        cfg_sig_required_next[d] = reg_wdata[3];
                    end
                    W_PRIORITY: begin
                        cfg_priority1_next[d*8+:8] = reg_wdata[7:0];
                        cfg_priority2_next[d*8+:8] = reg_wdata[15:8];
                    end
                    W_CLOCK_QUALITY:    cfg_quality_next[d*32+:32] = reg_wdata;
                    W_PORT_ROLE:        cfg_port_role_next[d*NP*2+:NP*2] = reg_wdata[NP*2-1:0];
                    W_ANN_INTERVAL:     cfg_ann_interval_next[d*32+:32] = reg_wdata;
                    W_ANN_LOG_INTERVAL: cfg_ann_log_interval_next[d*8+:8] = reg_wdata[7:0];
                    W_ANN_TIMEOUT:      cfg_ann_timeout_next[d*32+:32] = reg_wdata;
                    W_STEPS_LIMIT:      cfg_steps_limit_next[d*16+:16] = reg_wdata[15:0];
                    W_TIME_SOURCE:      cfg_time_source_next[d*32+:32] = reg_wdata;
                    W_SIG_INTERVAL:     cfg_sig_interval_next[d*32+:32] = reg_wdata;
                    W_SIG_LOG_INTERVAL: cfg_sig_log_interval_next[d*8+:8] = reg_wdata[7:0];
                    W_SIG_TIMEOUT:      cfg_sig_timeout_next[d*32+:32] = reg_wdata;
                    default:            ;
                endcase
            end

            // Reading the low identity word latches the high word
            if (decoded && !reg_write && (reg_dom == d[1:0]) && (reg_word == W_GM_ID_LO)) begin
                id_high_next[d*32+:32] = gm_id[d*64+32+:32];
            end
        end
    end

    // Count in the counter store, a write clears and the same cycle's event still counts
    assign counter_hit    = decoded && (reg_word >= W_COUNTER0);
    assign counter_number = {reg_dom, reg_word[2:0]};
    assign counter_index  = counter_number[INDEX_W-1:0];

    atw_count_store #(
        .NUM_COUNTERS(ND * NUM_COUNTERS)
    ) u_counters (
        .clk      (clk),
        .rst_n    (rst_n),
        .inc      (count_inc),
        .cmd_read (counter_hit && !reg_write),
        .cmd_clear(counter_hit && reg_write),
        .cmd_index(counter_index),
        .rd_data  (counter_rdata)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            rdata_reg            <= {DW{1'b0}};
            reg_hit              <= 1'b0;
            id_high_reg          <= {ND * 32{1'b0}};
            cfg_gm               <= {ND{1'b0}};
            cfg_sig_enable       <= {ND{1'b0}};
            cfg_auto             <= {ND{1'b0}};
            cfg_sig_required     <= {ND{1'b0}};
            cfg_priority1        <= {ND{RESET_PRIORITY[7:0]}};
            cfg_priority2        <= {ND{RESET_PRIORITY[15:8]}};
            cfg_quality          <= {ND{RESET_QUALITY}};
            cfg_port_role        <= {ND * NP * 2{1'b0}};
            cfg_ann_interval     <= {ND{RESET_INTERVAL}};
            cfg_ann_log_interval <= {ND * 8{1'b0}};
            cfg_ann_timeout      <= {ND{RESET_TIMEOUT}};
            cfg_steps_limit      <= {ND{RESET_STEPS_LIMIT}};
            cfg_time_source      <= {ND{RESET_TIME_SOURCE}};
            cfg_sig_interval     <= {ND{RESET_INTERVAL}};
            cfg_sig_log_interval <= {ND * 8{1'b0}};
            cfg_sig_timeout      <= {ND{RESET_SIG_TIMEOUT}};
        end else begin
            rdata_reg            <= rdata_next;
            reg_hit              <= hit_next;
            id_high_reg          <= id_high_next;
            cfg_gm               <= cfg_gm_next;
            cfg_sig_enable       <= cfg_sig_enable_next;
            cfg_auto             <= cfg_auto_next;
            cfg_sig_required     <= cfg_sig_required_next;
            cfg_priority1        <= cfg_priority1_next;
            cfg_priority2        <= cfg_priority2_next;
            cfg_quality          <= cfg_quality_next;
            cfg_port_role        <= cfg_port_role_next;
            cfg_ann_interval     <= cfg_ann_interval_next;
            cfg_ann_log_interval <= cfg_ann_log_interval_next;
            cfg_ann_timeout      <= cfg_ann_timeout_next;
            cfg_steps_limit      <= cfg_steps_limit_next;
            cfg_time_source      <= cfg_time_source_next;
            cfg_sig_interval     <= cfg_sig_interval_next;
            cfg_sig_log_interval <= cfg_sig_log_interval_next;
            cfg_sig_timeout      <= cfg_sig_timeout_next;
        end
    end

    assign reg_rdata = rdata_reg | counter_rdata;

endmodule
