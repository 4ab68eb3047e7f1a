// Port timestamping unit

`include "atw_defs.vh"

module atw_tsu #(
    parameter NUM_DOMAINS = 4,
    parameter FIFO_DEPTH  = 16
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire [ `ATW_PORT_W-1:0] port_index,
    input wire                    port_rst,
    input wire [`ATW_EPOCH_W-1:0] port_epoch,

    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    input wire                                port_speed,
    input wire [             `ATW_TIME_W-1:0] local_time,
    input wire [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,

    input  wire                    rx_sof,
    input  wire [`ATW_PHASE_W-1:0] rx_phase,
    input  wire                    rx_meta_valid,
    input  wire [             3:0] rx_meta_type,
    input  wire [  `ATW_DOM_W-1:0] rx_meta_dom,
    output wire                    rx_ts_valid,
    output wire [   `ATW_TS_W-1:0] rx_ts_local,
    output wire [   `ATW_TS_W-1:0] rx_ts_dom,
    output wire [`ATW_EPOCH_W-1:0] rx_ts_step_epoch,
    output wire [   `ATW_TS_W-1:0] rx_sof_ts,

    input  wire                     tx_sof,
    input  wire [`ATW_HANDLE_W-1:0] tx_handle,
    input  wire [             15:0] tx_seq,
    input  wire [   `ATW_DOM_W-1:0] tx_dom,
    input  wire [ `ATW_EPOCH_W-1:0] tx_dom_epoch,
    input  wire                     tx_rec_req,
    input  wire                     tx_sw_req,
    input  wire [             15:0] tx_sw_tag,
    input  wire                     tx_phase_valid,
    input  wire [ `ATW_PHASE_W-1:0] tx_phase,
    input  wire                     tx_eof,
    input  wire                     tx_err,
    output wire                     tx_ts_valid,
    output wire [    `ATW_TS_W-1:0] tx_ts_local,
    output wire [    `ATW_TS_W-1:0] tx_ts_dom,

    output wire [`ATW_NUM_ENGINES-1:0] rec_valid,
    output wire [      `ATW_REC_W-1:0] rec_data,
    input  wire [`ATW_NUM_ENGINES-1:0] rec_ready,

    output wire [`ATW_IRQ_W-1:0] irq_event
);

    localparam SW = `ATW_TS_W;
    localparam EW = `ATW_EPOCH_W;
    localparam RW = `ATW_REC_W;
    localparam SWTS_W = 16 + SW;
    localparam LEVEL_W = $clog2(FIFO_DEPTH + 1);
    localparam ADJ_W = 40;

    // Adder requesters, egress first
    localparam NUM_ADD = 5;
    localparam ADD_TX_DOM = 0;
    localparam ADD_TX_LOCAL = 1;
    localparam ADD_RX_SOF = 2;
    localparam ADD_RX_LOCAL = 3;
    localparam ADD_RX_DOM = 4;

    // Port windows are 0x400 apart
    wire [15:0] window = `ATW_WIN_PORT0 + {{(6 - `ATW_PORT_W) {1'b0}}, port_index, 10'd0} + `ATW_PWIN_TSU;

    // Register offsets
    localparam [7:0] OFS_RX_LAT_1G = 8'h00;
    localparam [7:0] OFS_RX_LAT_100M = 8'h04;
    localparam [7:0] OFS_TX_LAT_1G = 8'h08;
    localparam [7:0] OFS_TX_LAT_100M = 8'h0C;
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

    localparam NUM_COUNTERS = 3;
    localparam CNT_PHASE_LATE = 0;
    localparam CNT_REC_DROP = 1;
    localparam CNT_SW_DROP = 2;

    reg     [               31:0] rx_lat_1g_reg;
    reg     [               31:0] rx_lat_100m_reg;
    reg     [               31:0] tx_lat_1g_reg;
    reg     [               31:0] tx_lat_100m_reg;
    reg     [               31:0] asymmetry_reg;
    reg     [             SW-1:0] sw_latch_reg;
    reg     [`ATW_REG_DATA_W-1:0] rdata_reg;
    reg     [`ATW_REG_DATA_W-1:0] rdata_next;
    reg                           hit_reg;
    reg                           hit_next;
    reg     [NUM_COUNTERS*32-1:0] count_reg;
    reg     [   NUM_COUNTERS-1:0] count_event;
    reg     [   NUM_COUNTERS-1:0] count_clear;
    reg     [NUM_COUNTERS*32-1:0] count_next;
    reg     [               31:0] count_value;
    reg     [     `ATW_IRQ_W-1:0] irq_reg;
    reg                           tag_read_reg;
    reg                           tag_read_next;
    wire                          sw_pop;
    wire    [`ATW_REG_DATA_W-1:0] tag_word;
    integer                       c;

    // Shared adder
    wire    [        NUM_ADD-1:0] add_valid;
    wire    [     NUM_ADD*SW-1:0] add_ts;
    wire    [  NUM_ADD*ADJ_W-1:0] add_adjust;
    wire    [        NUM_ADD-1:0] add_grant;
    wire    [        NUM_ADD-1:0] sum_valid;
    wire    [             SW-1:0] sum_ts;
    wire    [          ADJ_W-1:0] rx_sof_adjust;
    wire    [          ADJ_W-1:0] rx_msg_adjust;
    wire    [          ADJ_W-1:0] tx_adjust;

    // Egress capture results
    wire                          dom_valid;
    wire                          done_valid;
    wire                          done_late;
    wire                          done_rec_req;
    wire                          done_sw_req;
    // No engine reads the egress step epoch, the record carries the request's
    // domain epoch instead
    // verilator lint_off UNUSEDSIGNAL
    wire    [             EW-1:0] done_step_epoch;
    // verilator lint_on UNUSEDSIGNAL
    wire    [             SW-1:0] done_ts_local;
    wire    [             SW-1:0] done_ts_dom;

    // Request fields held from sof
    reg     [  `ATW_HANDLE_W-1:0] handle_reg;
    reg     [               15:0] seq_reg;
    reg     [             EW-1:0] dom_epoch_reg;
    reg     [               15:0] sw_tag_reg;

    // Stores
    wire                          rec_s_ready;
    wire                          rec_m_valid;
    wire    [             RW-1:0] rec_m_data;
    wire                          rec_m_ready;
    // verilator lint_off UNUSEDSIGNAL
    wire    [        LEVEL_W-1:0] rec_level;
    // verilator lint_on UNUSEDSIGNAL
    wire                          sw_s_ready;
    wire                          sw_m_valid;
    wire    [         SWTS_W-1:0] sw_m_data;
    wire    [        LEVEL_W-1:0] sw_level;
    reg     [             RW-1:0] record;
    wire                          engine_ok;
    wire                          rec_want;
    wire                          sw_want;
    wire                          rec_write;
    wire                          rec_push;
    wire                          sw_push;
    wire                          tx_end_good;
    reg                           rec_held_reg;
    reg                           rec_lost_reg;

    wire                          sel = reg_valid && ((reg_addr & 16'hFF00) == window);
    wire    [                7:0] offset = reg_addr[7:0];
    wire                          rd = sel && !reg_write;
    wire                          wr = sel && reg_write;

    atw_tsu_rx #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .ADJ_W      (ADJ_W)
    ) u_rx (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_speed      (port_speed),
        .rx_lat_1g       (rx_lat_1g_reg),
        .rx_lat_100m     (rx_lat_100m_reg),
        .asymmetry       (asymmetry_reg),
        .local_time      (local_time),
        .dom_time        (dom_time),
        .dom_step_epoch  (dom_step_epoch),
        .rx_sof          (rx_sof),
        .rx_phase        (rx_phase),
        .rx_meta_valid   (rx_meta_valid),
        .rx_meta_type    (rx_meta_type),
        .rx_meta_dom     (rx_meta_dom),
        .add_sof_valid   (add_valid[ADD_RX_SOF]),
        .add_local_valid (add_valid[ADD_RX_LOCAL]),
        .add_dom_valid   (add_valid[ADD_RX_DOM]),
        .add_sof_ts      (add_ts[ADD_RX_SOF*SW+:SW]),
        .add_local_ts    (add_ts[ADD_RX_LOCAL*SW+:SW]),
        .add_dom_ts      (add_ts[ADD_RX_DOM*SW+:SW]),
        .add_sof_adjust  (rx_sof_adjust),
        .add_msg_adjust  (rx_msg_adjust),
        .add_sof_grant   (add_grant[ADD_RX_SOF]),
        .add_local_grant (add_grant[ADD_RX_LOCAL]),
        .add_dom_grant   (add_grant[ADD_RX_DOM]),
        .sum_sof_valid   (sum_valid[ADD_RX_SOF]),
        .sum_local_valid (sum_valid[ADD_RX_LOCAL]),
        .sum_dom_valid   (sum_valid[ADD_RX_DOM]),
        .sum_ts          (sum_ts),
        .rx_ts_valid     (rx_ts_valid),
        .rx_ts_local     (rx_ts_local),
        .rx_ts_dom       (rx_ts_dom),
        .rx_ts_step_epoch(rx_ts_step_epoch),
        .rx_sof_ts       (rx_sof_ts)
    );

    atw_tsu_tx #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .ADJ_W      (ADJ_W)
    ) u_tx (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (port_rst),
        .port_speed     (port_speed),
        .tx_lat_1g      (tx_lat_1g_reg),
        .tx_lat_100m    (tx_lat_100m_reg),
        .local_time     (local_time),
        .dom_time       (dom_time),
        .dom_step_epoch (dom_step_epoch),
        .tx_sof         (tx_sof),
        .tx_dom         (tx_dom),
        .tx_rec_req     (tx_rec_req),
        .tx_sw_req      (tx_sw_req),
        .tx_phase_valid (tx_phase_valid),
        .tx_phase       (tx_phase),
        .add_dom_valid  (add_valid[ADD_TX_DOM]),
        .add_local_valid(add_valid[ADD_TX_LOCAL]),
        .add_dom_ts     (add_ts[ADD_TX_DOM*SW+:SW]),
        .add_local_ts   (add_ts[ADD_TX_LOCAL*SW+:SW]),
        .add_adjust     (tx_adjust),
        .add_dom_grant  (add_grant[ADD_TX_DOM]),
        .add_local_grant(add_grant[ADD_TX_LOCAL]),
        .sum_dom_valid  (sum_valid[ADD_TX_DOM]),
        .sum_local_valid(sum_valid[ADD_TX_LOCAL]),
        .sum_ts         (sum_ts),
        .dom_valid      (dom_valid),
        .done_valid     (done_valid),
        .done_late      (done_late),
        .done_rec_req   (done_rec_req),
        .done_sw_req    (done_sw_req),
        .done_step_epoch(done_step_epoch),
        .done_ts_local  (done_ts_local),
        .done_ts_dom    (done_ts_dom)
    );

    assign add_adjust = {rx_msg_adjust, rx_msg_adjust, rx_sof_adjust, tx_adjust, tx_adjust};

    atw_tsu_add #(
        .NUM_REQ(NUM_ADD),
        .ADJ_W  (ADJ_W)
    ) u_add (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_valid (add_valid),
        .req_ts    (add_ts),
        .req_adjust(add_adjust),
        .req_grant (add_grant),
        .out_valid (sum_valid),
        .out_ts    (sum_ts)
    );

    // The editor takes the domain time as it leaves the adder, the
    // LocalClock time follows one cycle later
    assign tx_ts_valid = dom_valid;
    assign tx_ts_dom   = sum_ts;
    assign tx_ts_local = done_ts_local;

    // Hold the request fields of the frame in flight
    always @(posedge clk) begin
        if (!rst_n) begin
            handle_reg    <= {`ATW_HANDLE_W{1'b0}};
            seq_reg       <= 16'd0;
            dom_epoch_reg <= {EW{1'b0}};
            sw_tag_reg    <= 16'd0;
        end else if (tx_sof) begin
            handle_reg    <= tx_handle;
            seq_reg       <= tx_seq;
            dom_epoch_reg <= tx_dom_epoch;
            sw_tag_reg    <= tx_sw_tag;
        end
    end

    // Build the two-step record
    always @(*) begin
        record                    = {RW{1'b0}};
        record[`ATW_R_HANDLE]     = handle_reg;
        record[`ATW_R_SEQ]        = seq_reg;
        record[`ATW_R_TS_LOCAL]   = done_ts_local;
        record[`ATW_R_TS_DOM]     = done_ts_dom;
        record[`ATW_R_PORT_EPOCH] = port_epoch;
        record[`ATW_R_DOM_EPOCH]  = dom_epoch_reg;
    end

    // Write records and software timestamps, dropping on a full store
    assign engine_ok   = (handle_reg[`ATW_H_ENG] < `ATW_NUM_ENGINES);
    assign rec_want    = done_valid && done_rec_req && !done_late && !port_rst;
    assign sw_want     = done_valid && done_sw_req && !done_late && !port_rst;
    assign rec_write   = rec_want && engine_ok && rec_s_ready;
    assign sw_push     = sw_want && sw_s_ready;

    // Commit the written record when its frame leaves without err
    assign tx_end_good = tx_eof && !tx_err && !port_rst;
    assign rec_push    = tx_end_good && rec_held_reg;

    // Hold the record's fate until the end of its frame. A record-carrying
    // frame is padded to 32 beats, so its eof follows the write.
    always @(posedge clk) begin
        if (!rst_n || port_rst || tx_sof || tx_eof) begin
            rec_held_reg <= 1'b0;
            rec_lost_reg <= 1'b0;
        end else if (rec_want) begin
            rec_held_reg <= rec_write;
            rec_lost_reg <= !rec_write;
        end
    end

    atw_tsu_store #(
        .WIDTH(RW),
        .DEPTH(FIFO_DEPTH)
    ) u_rec_store (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (port_rst),
        .s_valid (rec_write),
        .s_ready (rec_s_ready),
        .s_data  (record),
        .s_commit(rec_push),
        .m_valid (rec_m_valid),
        .m_ready (rec_m_ready),
        .m_data  (rec_m_data),
        .level   (rec_level)
    );

    // Route the head record to its engine
    genvar e;
    generate
        for (e = 0; e < `ATW_NUM_ENGINES; e = e + 1) begin : g_engine
            assign rec_valid[e] = rec_m_valid && (rec_m_data[`ATW_H_ENG] == e);
        end
    endgenerate

    assign rec_m_ready = |(rec_valid & rec_ready);
    assign rec_data    = rec_m_data;

    atw_tsu_store #(
        .WIDTH(SWTS_W),
        .DEPTH(FIFO_DEPTH)
    ) u_sw_store (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (port_rst),
        .s_valid (sw_push),
        .s_ready (sw_s_ready),
        .s_data  ({sw_tag_reg, done_ts_local}),
        .s_commit(sw_push),
        .m_valid (sw_m_valid),
        .m_ready (sw_pop),
        .m_data  (sw_m_data),
        .level   (sw_level)
    );

    // Count drops
    always @(*) begin
        count_event                 = {NUM_COUNTERS{1'b0}};
        count_event[CNT_PHASE_LATE] = done_valid && done_late;
        count_event[CNT_REC_DROP]   = tx_end_good && rec_lost_reg;
        count_event[CNT_SW_DROP]    = sw_want && !sw_s_ready;
        count_clear                 = {NUM_COUNTERS{1'b0}};
        if (wr) begin
            count_clear[CNT_PHASE_LATE] = (offset == OFS_PHASE_LATE);
            count_clear[CNT_REC_DROP]   = (offset == OFS_REC_DROP);
            count_clear[CNT_SW_DROP]    = (offset == OFS_SW_DROP);
        end
    end

    // Saturate the counters, a clear in the same cycle keeps the new event
    always @(*) begin
        for (c = 0; c < NUM_COUNTERS; c = c + 1) begin
            count_value = count_clear[c] ? 32'd0 : count_reg[c*32+:32];
            if (count_event[c] && count_value != 32'hFFFF_FFFF) begin
                count_value = count_value + 1'b1;
            end
            count_next[c*32+:32] = count_value;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg <= {(NUM_COUNTERS * 32) {1'b0}};
        end else begin
            count_reg <= count_next;
        end
    end

    // Configuration writes
    always @(posedge clk) begin
        if (!rst_n) begin
            rx_lat_1g_reg   <= 32'd0;
            rx_lat_100m_reg <= 32'd0;
            tx_lat_1g_reg   <= 32'd0;
            tx_lat_100m_reg <= 32'd0;
            asymmetry_reg   <= 32'd0;
        end else if (wr) begin
            case (offset)
                OFS_RX_LAT_1G:   rx_lat_1g_reg <= reg_wdata;
                OFS_RX_LAT_100M: rx_lat_100m_reg <= reg_wdata;
                OFS_TX_LAT_1G:   tx_lat_1g_reg <= reg_wdata;
                OFS_TX_LAT_100M: tx_lat_100m_reg <= reg_wdata;
                OFS_ASYMMETRY:   asymmetry_reg <= reg_wdata;
                default:         ;
            endcase
        end
    end

    // Decode reads, the tag word pops the software store
    always @(*) begin
        hit_next      = 1'b0;
        rdata_next    = 32'd0;
        tag_read_next = 1'b0;
        if (sel) begin
            hit_next = 1'b1;
            case (offset)
                OFS_RX_LAT_1G:    rdata_next = rx_lat_1g_reg;
                OFS_RX_LAT_100M:  rdata_next = rx_lat_100m_reg;
                OFS_TX_LAT_1G:    rdata_next = tx_lat_1g_reg;
                OFS_TX_LAT_100M:  rdata_next = tx_lat_100m_reg;
                OFS_ASYMMETRY:    rdata_next = asymmetry_reg;
                OFS_SW_TS_TAG:    tag_read_next = rd;
                OFS_SW_TS_FRAC:   rdata_next = {16'd0, sw_latch_reg[`ATW_TS_FRAC]};
                OFS_SW_TS_NS:     rdata_next = {2'd0, sw_latch_reg[`ATW_TS_NS]};
                OFS_SW_TS_SEC_LO: rdata_next = sw_latch_reg[77:46];
                OFS_SW_TS_SEC_HI: rdata_next = {16'd0, sw_latch_reg[93:78]};
                OFS_SW_TS_LEVEL:  rdata_next = {{(32 - LEVEL_W) {1'b0}}, sw_level};
                OFS_PHASE_LATE:   rdata_next = count_reg[CNT_PHASE_LATE*32+:32];
                OFS_REC_DROP:     rdata_next = count_reg[CNT_REC_DROP*32+:32];
                OFS_SW_DROP:      rdata_next = count_reg[CNT_SW_DROP*32+:32];
                default:          hit_next = 1'b0;
            endcase
            if (!rd) begin
                rdata_next = 32'd0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rdata_reg    <= 32'd0;
            hit_reg      <= 1'b0;
            tag_read_reg <= 1'b0;
            sw_latch_reg <= {SW{1'b0}};
        end else begin
            rdata_reg    <= rdata_next;
            hit_reg      <= hit_next;
            tag_read_reg <= tag_read_next;
            if (sw_pop) begin
                sw_latch_reg <= sw_m_data[SW-1:0];
            end
        end
    end

    // Answer a tag read from the store head in the response cycle and pop it
    // there. The head is fetched by then whenever the store held an entry in
    // the read cycle, because pushes are at least eight cycles apart.
    assign sw_pop    = tag_read_reg && sw_m_valid;
    assign tag_word  = sw_pop ? {1'b1, 15'd0, sw_m_data[SWTS_W-1-:16]} : 32'd0;
    assign reg_rdata = rdata_reg | tag_word;
    assign reg_hit   = hit_reg;

    // Raise interrupt events
    always @(posedge clk) begin
        if (!rst_n) begin
            irq_reg <= {`ATW_IRQ_W{1'b0}};
        end else begin
            irq_reg                   <= {`ATW_IRQ_W{1'b0}};
            irq_reg[`ATW_IRQ_SW_TS]   <= sw_push;
            irq_reg[`ATW_IRQ_TS_DROP] <= |count_event;
        end
    end

    assign irq_event = irq_reg;

endmodule
