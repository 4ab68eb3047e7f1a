// Egress editor unit testbench

`include "atw_defs.vh"

module tb_edit_bench #(
    parameter NP = 4
);

    import atw_ref_pkg::*;

    localparam ND = 4;
    localparam NUM_MUL = `ATW_MUL_EDIT0 + NP;
    localparam CLIENT = `ATW_MUL_EDIT0;
    localparam TAGW = `ATW_ARITH_TAG_W;
    localparam QW = `ATW_TXREQ_W;
    localparam TW = `ATW_TIME_W;
    localparam FRAMES = 1200;
    localparam CORNER_ROUNDS = 12;
    localparam PHASE_ROUNDS = 6;
    localparam RSP_DELAY_MAX = 8;
    localparam OFFSETS = 9;
    localparam WATCHDOG = 2000000;
    localparam logic [31:0] TX_LAT = 32'd9876543;
    localparam logic [15:0] TSU_BASE = `ATW_WIN_PORT0 + `ATW_PWIN_TSU;
    localparam logic [15:0] EDIT_BASE = `ATW_WIN_PORT0 + `ATW_PWIN_EDIT;
    localparam logic [47:0] SRC_MAC = 48'h02_41_54_57_00_01;
    localparam logic [63:0] CLOCK_ID = 64'h0011_22FF_FE33_4455;

    logic clk = 1'b0;
    logic rst_n = 1'b0;

    // Stop the clock of a bench that does not run, so it draws no random numbers
    always #5 if (active) clk = ~clk;

    // Clocks of the design
    logic [TW-1:0]    local_time;
    logic [ND*TW-1:0] dom_time;

    function automatic logic [TW-1:0] tick(logic [TW-1:0] t);
        logic [32:0] frac;
        logic [31:0] ns;
        logic [47:0] sec;
        frac = {1'b0, t[`ATW_TIME_FRAC]} + 33'h0_8000_0000;
        ns = {2'b00, t[`ATW_TIME_NS]} + 32'd12 + {31'd0, frac[32]};
        sec = t[`ATW_TIME_SEC];
        if (ns >= 32'd1000000000) begin
            ns = ns - 32'd1000000000;
            sec = sec + 1'b1;
        end
        return {sec, ns[29:0], frac[31:0]};
    endfunction

    always @(posedge clk) begin
        local_time <= tick(local_time);
        for (int d = 0; d < ND; d++) dom_time[d*TW +: TW] <= tick(dom_time[d*TW +: TW]);
    end

    // Register bus
    logic        reg_valid = 1'b0;
    logic        reg_write = 1'b0;
    logic [15:0] reg_addr = '0;
    logic [31:0] reg_wdata = '0;
    logic [31:0] edit_rdata;
    logic [31:0] tsu_rdata;
    logic        edit_hit;
    logic        tsu_hit;

    // Domain table and link delays
    logic [ND-1:0]                cfg_dom_enable;
    logic [ND*8-1:0]              cfg_dom_number;
    logic [ND*4-1:0]              cfg_dom_major_sdo;
    logic [ND*`ATW_RATE_W-1:0]    dom_rate_ratio;
    logic [NP*`ATW_IVL_W-1:0]     link_delay;

    // Editor input, from the builder or from the MAC driver
    logic                  sel_local = 1'b0;
    logic                  mac_valid = 1'b0;
    logic [15:0]           mac_data = '0;
    logic                  mac_sof = 1'b0;
    logic                  mac_eof = 1'b0;
    logic                  mac_odd = 1'b0;
    logic                  mac_transit = 1'b0;
    logic [`ATW_TS_W-1:0]  mac_ts = '0;
    logic [2:0]            mac_in_port = '0;
    logic                  e_valid;
    logic [15:0]           e_data;
    logic                  e_sof;
    logic                  e_eof;
    logic                  e_odd;
    logic                  e_err;
    logic                  e_ready;
    logic [QW-1:0]         e_req;

    // Builder
    logic                  bld_s_valid = 1'b0;
    logic                  bld_s_ready;
    logic [2:0]            bld_s_line = '0;
    logic [QW-1:0]         bld_s_req = '0;
    logic                  bld_valid;
    logic [15:0]           bld_data;
    logic                  bld_sof;
    logic                  bld_eof;
    logic                  bld_err;
    logic [QW-1:0]         bld_req;

    // Body writer and body memory in front of the builder
    logic                        stg_load = 1'b0;
    logic [2:0]                  stg_line = '0;
    logic                        stg_origin_now = 1'b0;
    logic [`ATW_BODY_W-1:0]      stg_body = '0;
    logic [63:0]                 stg_corr = '0;
    logic                        stg_busy;
    logic                        stg_valid;
    logic [`ATW_BWR_W-1:0]       stg_data;
    logic [`ATW_NUM_ENGINES-1:0] store_ready;
    logic [`ATW_NUM_TXQ-1:0]     store_full;
    logic [2:0]                  store_slot;
    logic                        body_rd_en;
    logic [5:0]                  body_rd_addr;
    logic [63:0]                 body_rd_data;
    logic                        bld_done;

    // PHY TX
    logic                  phy_valid;
    logic [15:0]           phy_data;
    logic                  phy_sof;
    logic                  phy_eof;
    logic                  phy_odd;
    logic                  phy_err;
    logic                  phy_ready = 1'b0;
    logic                  phase_valid = 1'b0;
    logic [3:0]            phase = '0;

    // Editor to TSU
    logic                        tx_sof;
    logic [`ATW_HANDLE_W-1:0]    tx_handle;
    logic [15:0]                 tx_seq;
    logic [`ATW_DOM_W-1:0]       tx_dom;
    logic [`ATW_EPOCH_W-1:0]     tx_dom_epoch;
    logic                        tx_rec_req;
    logic                        tx_sw_req;
    logic [15:0]                 tx_sw_tag;
    logic                        tx_ts_valid;
    logic [`ATW_TS_W-1:0]        tx_ts_local;
    logic [`ATW_TS_W-1:0]        tx_ts_dom;

    // Multiplier
    wire  [NUM_MUL-1:0]        mul_req_valid;
    wire  [NUM_MUL-1:0]        mul_req_ready;
    wire  [NUM_MUL*48-1:0]     mul_req_a;
    wire  [NUM_MUL*32-1:0]     mul_req_b;
    wire  [NUM_MUL*TAGW-1:0]   mul_req_tag;
    wire  [NUM_MUL-1:0]        mul_rsp_valid;
    wire  [79:0]               mul_rsp_product;
    wire  [TAGW-1:0]           mul_rsp_tag;
    logic [NUM_MUL-1:0]        hog_valid = '0;
    logic [NUM_MUL*48-1:0]     hog_a = '0;
    logic [NUM_MUL*32-1:0]     hog_b = '0;
    logic                      edit_rsp_valid;
    logic [79:0]               edit_rsp_product;
    logic [TAGW-1:0]           edit_rsp_tag;

    assign e_valid = sel_local ? bld_valid : mac_valid;
    assign e_data = sel_local ? bld_data : mac_data;
    assign e_sof = sel_local ? bld_sof : mac_sof;
    assign e_eof = sel_local ? bld_eof : mac_eof;
    assign e_odd = sel_local ? 1'b0 : mac_odd;
    assign e_err = sel_local ? bld_err : 1'b0;
    assign e_req = bld_req;

    atw_tx_stage #(
        .NUM_PORTS(1)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .port_rst       (1'b0),
        .load           (stg_load),
        .load_port      (1'b0),
        .load_line      (stg_line),
        .load_origin_now(stg_origin_now),
        .load_body      (stg_body),
        .load_corr      (stg_corr),
        .busy           (stg_busy),
        .m_valid        (stg_valid),
        .m_port         (),
        .m_data         (stg_data),
        .m_ready        (store_ready[0])
    );

    atw_tx_store u_store (
        .clk       (clk),
        .rst_n     (rst_n),
        .port_rst  (1'b0),
        .s_valid   ({{(`ATW_NUM_ENGINES - 1) {1'b0}}, stg_valid}),
        .s_data    ({{((`ATW_NUM_ENGINES - 1) * `ATW_BWR_W) {1'b0}}, stg_data}),
        .s_ready   (store_ready),
        .line_full (store_full),
        .take      (bld_s_valid && bld_s_ready),
        .take_line (bld_s_line),
        .take_slot (store_slot),
        .drop      ('0),
        .build_done(bld_done),
        .rd_en     (body_rd_en),
        .rd_addr   (body_rd_addr),
        .rd_data   (body_rd_data)
    );

    atw_tx_build u_build (
        .clk          (clk),
        .rst_n        (rst_n),
        .port_index   (3'd0),
        .port_rst     (1'b0),
        .cfg_clock_id (CLOCK_ID),
        .src_mac      (SRC_MAC),
        .s_valid      (bld_s_valid),
        .s_ready      (bld_s_ready),
        .s_line       (bld_s_line),
        .s_req        (bld_s_req),
        .s_slot       (store_slot),
        .body_rd_en   (body_rd_en),
        .body_rd_addr (body_rd_addr),
        .body_rd_data (body_rd_data),
        .done         (bld_done),
        .tr_rd_valid  (),
        .tr_rd_ready  (1'b0),
        .tr_rd_port   (),
        .tr_rd_slot   (),
        .tr_rd_index  (),
        .tr_rsp_valid (1'b0),
        .tr_rsp_data  (64'd0),
        .tr_hold_valid(),
        .tr_hold_port (),
        .tr_hold_slot (),
        .tr_hold_set  (),
        .m_valid      (bld_valid),
        .m_data       (bld_data),
        .m_sof        (bld_sof),
        .m_eof        (bld_eof),
        .m_err        (bld_err),
        .m_ready      (sel_local && e_ready),
        .m_req        (bld_req),
        .underrun     ()
    );

    atw_edit #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND)
    ) dut (
        .clk                 (clk),
        .rst_n               (rst_n),
        .port_index          (3'd0),
        .port_rst            (!rst_n),
        .port_speed          (1'b1),
        .local_time          (local_time),
        .cfg_dom_enable      (cfg_dom_enable),
        .cfg_dom_number      (cfg_dom_number),
        .cfg_dom_major_sdo   (cfg_dom_major_sdo),
        .dom_rate_ratio      (dom_rate_ratio),
        .reg_valid           (reg_valid),
        .reg_write           (reg_write),
        .reg_addr            (reg_addr),
        .reg_wdata           (reg_wdata),
        .reg_rdata           (edit_rdata),
        .reg_hit             (edit_hit),
        .s_valid             (e_valid),
        .s_data              (e_data),
        .s_sof               (e_sof),
        .s_eof               (e_eof),
        .s_odd               (e_odd),
        .s_err               (e_err),
        .s_ready             (e_ready),
        .s_local             (sel_local),
        .s_req               (e_req),
        .s_transit           (mac_transit),
        .s_ts                (mac_ts),
        .s_in_port           (mac_in_port),
        .s_sw_req            (1'b0),
        .s_sw_tag            (16'd0),
        .m_phy_tx_valid      (phy_valid),
        .m_phy_tx_data       (phy_data),
        .m_phy_tx_sof        (phy_sof),
        .m_phy_tx_eof        (phy_eof),
        .m_phy_tx_odd        (phy_odd),
        .m_phy_tx_err        (phy_err),
        .m_phy_tx_ready      (phy_ready),
        .m_phy_tx_phase_valid(phase_valid),
        .m_phy_tx_phase      (phase),
        .tx_sof              (tx_sof),
        .tx_handle           (tx_handle),
        .tx_seq              (tx_seq),
        .tx_dom              (tx_dom),
        .tx_dom_epoch        (tx_dom_epoch),
        .tx_rec_req          (tx_rec_req),
        .tx_sw_req           (tx_sw_req),
        .tx_sw_tag           (tx_sw_tag),
        .tx_ts_valid         (tx_ts_valid),
        .tx_ts_local         (tx_ts_local),
        .tx_ts_dom           (tx_ts_dom),
        .link_delay          (link_delay),
        .mul_req_valid       (mul_req_valid[CLIENT]),
        .mul_req_ready       (mul_req_ready[CLIENT]),
        .mul_req_a           (mul_req_a[CLIENT*48 +: 48]),
        .mul_req_b           (mul_req_b[CLIENT*32 +: 32]),
        .mul_req_tag         (mul_req_tag[CLIENT*TAGW +: TAGW]),
        .mul_rsp_valid       (edit_rsp_valid),
        .mul_rsp_product     (edit_rsp_product),
        .mul_rsp_tag         (edit_rsp_tag)
    );

    // Delay the answers to the editor by rsp_delay cycles, as a longer arbitration wait would.
    // The sweep stays below the wait bound of NUM_MUL - 1 cycles at 8 ports.
    int                    rsp_delay = 0;
    logic [RSP_DELAY_MAX-1:0] rsp_valid_line;
    logic [79:0]           rsp_product_line[RSP_DELAY_MAX];
    logic [TAGW-1:0]       rsp_tag_line[RSP_DELAY_MAX];

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_valid_line <= '0;
        end else begin
            rsp_valid_line <= {rsp_valid_line[RSP_DELAY_MAX-2:0], mul_rsp_valid[CLIENT]};
        end
        rsp_product_line[0] <= mul_rsp_product;
        rsp_tag_line[0] <= mul_rsp_tag;
        for (int k = 1; k < RSP_DELAY_MAX; k++) begin
            rsp_product_line[k] <= rsp_product_line[k-1];
            rsp_tag_line[k] <= rsp_tag_line[k-1];
        end
    end

    assign edit_rsp_valid = (rsp_delay == 0) ? mul_rsp_valid[CLIENT] : rsp_valid_line[rsp_delay-1];
    assign edit_rsp_product = (rsp_delay == 0) ? mul_rsp_product : rsp_product_line[rsp_delay-1];
    assign edit_rsp_tag = (rsp_delay == 0) ? mul_rsp_tag : rsp_tag_line[rsp_delay-1];

    // Ingress frames on the TSU, timed from each accepted egress sof so that
    // the ingress sums meet the egress sums in the shared adder: the two sof
    // in one cycle with domainNumber 3, 4 or 10 cycles later, and the
    // ingress sof 3 or 4 cycles after the egress sof
    localparam RX_PLANS = 5;
    localparam int RX_SOF_AT[RX_PLANS] = '{0, 0, 0, 3, 4};
    localparam int RX_META_AT[RX_PLANS] = '{3, 4, 10, 13, 14};

    logic                  rx_sof;
    logic                  rx_meta_valid;
    logic [1:0]            rx_meta_dom;
    logic                  rx_ts_valid;
    logic [`ATW_TS_W-1:0]  rx_ts_local;
    logic [`ATW_TS_W-1:0]  rx_ts_dom;
    logic [`ATW_TS_W-1:0]  rx_sof_ts;
    int                    rx_plan = 0;
    int                    rx_age = -1;
    int                    rx_sof_age = -1;
    int                    rx_checked = 0;
    int                    rx_same_cycle = 0;
    logic [TW-1:0]         rx_local_clock;
    logic [ND*TW-1:0]      rx_dom_clocks;
    logic [TW-1:0]         rx_dom_clock;

    assign rx_sof        = (tx_sof && RX_SOF_AT[rx_plan] == 0) || (rx_age >= 0 && rx_age == RX_SOF_AT[rx_plan]);
    assign rx_meta_valid = rx_age >= 0 && rx_age == RX_META_AT[rx_plan];
    assign rx_meta_dom   = 2'(serial);

    // Check rx_sof_ts in the cycle MAC RX takes it and the message sums
    // against the clocks of the sof cycle, with latency and phase 0
    always @(posedge clk) begin
        if (!rst_n) begin
            rx_age = -1;
            rx_sof_age = -1;
        end else begin
            if (rx_sof) begin
                rx_sof_age = 0;
                rx_local_clock = local_time;
                rx_dom_clocks = dom_time;
                if (tx_sof) rx_same_cycle++;
            end else if (rx_sof_age >= 0) begin
                rx_sof_age++;
            end
            if (rx_sof_age == 5) begin
                rx_checked++;
                if (rx_sof_ts !== ts_of(rx_local_clock)) fail($sformatf("rx_sof_ts %0h, expected %0h", rx_sof_ts, ts_of(rx_local_clock)));
                rx_sof_age = -1;
            end
            if (rx_ts_valid) begin
                rx_checked++;
                if (rx_ts_local !== ts_of(rx_local_clock) || rx_ts_dom !== ts_of(rx_dom_clock))
                    fail($sformatf("ingress sums %0h %0h, expected %0h %0h", rx_ts_local, rx_ts_dom,
                                   ts_of(rx_local_clock), ts_of(rx_dom_clock)));
            end
            if (rx_meta_valid) begin
                rx_dom_clock = rx_dom_clocks[rx_meta_dom*TW+:TW];
                rx_age = -1;
                rx_plan = (rx_plan + 1) % RX_PLANS;
            end else if (tx_sof && rx_age < 0) begin
                rx_age = 1;
            end else if (rx_age >= 0) begin
                rx_age++;
            end
        end
    end

    atw_tsu #(
        .NUM_DOMAINS(ND),
        .FIFO_DEPTH (16)
    ) u_tsu (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_index      (3'd0),
        .port_rst        (!rst_n),
        .port_epoch      (4'd0),
        .reg_valid       (reg_valid),
        .reg_write       (reg_write),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_rdata       (tsu_rdata),
        .reg_hit         (tsu_hit),
        .port_speed      (1'b1),
        .local_time      (local_time),
        .dom_time        (dom_time),
        .dom_step_epoch  ('0),
        .rx_sof          (rx_sof),
        .rx_phase        (4'd0),
        .rx_meta_valid   (rx_meta_valid),
        .rx_meta_type    (`ATW_MSG_PDELAY_REQ),
        .rx_meta_dom     (rx_meta_dom),
        .rx_ts_valid     (rx_ts_valid),
        .rx_ts_local     (rx_ts_local),
        .rx_ts_dom       (rx_ts_dom),
        .rx_ts_step_epoch(),
        .rx_sof_ts       (rx_sof_ts),
        .tx_sof          (tx_sof),
        .tx_handle       (tx_handle),
        .tx_seq          (tx_seq),
        .tx_dom          (tx_dom),
        .tx_dom_epoch    (tx_dom_epoch),
        .tx_rec_req      (tx_rec_req),
        .tx_sw_req       (tx_sw_req),
        .tx_sw_tag       (tx_sw_tag),
        .tx_phase_valid  (phase_valid),
        .tx_phase        (phase),
        .tx_eof          (phy_valid && phy_ready && phy_eof),
        .tx_err          (phy_err),
        .tx_ts_valid     (tx_ts_valid),
        .tx_ts_local     (tx_ts_local),
        .tx_ts_dom       (tx_ts_dom),
        .rec_valid       (),
        .rec_data        (),
        .rec_ready       ('1),
        .irq_event       ()
    );

    // Other clients load the multiplier
    genvar c;
    generate
        for (c = 0; c < NUM_MUL; c = c + 1) begin : g_hog
            if (c != CLIENT) begin : g_other
                assign mul_req_valid[c] = hog_valid[c];
                assign mul_req_a[c*48 +: 48] = hog_a[c*48 +: 48];
                assign mul_req_b[c*32 +: 32] = hog_b[c*32 +: 32];
                assign mul_req_tag[c*TAGW +: TAGW] = '0;
            end
        end
    endgenerate

    atw_arith #(
        .NUM_MUL(NUM_MUL),
        .NUM_DIV(2)
    ) u_arith (
        .clk            (clk),
        .rst_n          (rst_n),
        .mul_req_valid  (mul_req_valid),
        .mul_req_ready  (mul_req_ready),
        .mul_req_a      (mul_req_a),
        .mul_req_b      (mul_req_b),
        .mul_req_tag    (mul_req_tag),
        .mul_rsp_valid  (mul_rsp_valid),
        .mul_rsp_product(mul_rsp_product),
        .mul_rsp_tag    (mul_rsp_tag),
        .div_req_valid  (2'b00),
        .div_req_ready  (),
        .div_req_num    ('0),
        .div_req_den    ('0),
        .div_req_tag    ('0),
        .div_rsp_valid  (),
        .div_rsp_quot   (),
        .div_rsp_rem    (),
        .div_rsp_ovf    (),
        .div_rsp_tag    ()
    );

    // One expected frame per frame given to the editor
    typedef struct {
        int          serial;
        bit          local_frame;
        atw_bytes_t  bytes;
        bit          fcs_bad;
        // transit
        bit          edit;
        bit          add_link;
        int          ptp_offset;
        int          ip_first;
        int          udp_first;
        bit          is_ipv6;
        bit          fix_csum;
        int          rate;
        atw_ts_t     ingress;
        logic [63:0] link;
        // local
        atw_msg_t    msg;
        int          dom;
        bit          one_step;
        bit          origin_now;
        atw_ts_t     ref_ts;
        int          ref_rate;
        // entry time of the first beat
        atw_ts_t     entry;
        atw_ts_t     entry_dom;
    } expect_t;

    expect_t blank;
    expect_t expect_queue[$];
    expect_t entry_queue[$];

    int     errors = 0;
    int     checks = 0;
    int     frames_out = 0;
    int     edited = 0;
    int     skipped = 0;
    int     csum_updated = 0;
    int     n_transit_edit = 0;
    int     n_one_step = 0;
    int     n_origin_now = 0;
    int     n_second_cross = 0;
    int     n_dom_cross = 0;
    int     n_late_phase = 0;
    int     n_stalled = 0;
    int     max_wait = 0;
    int     hog_mode = 0;
    int     stall_mode = 0;
    logic [1:0] tc_cfg = 2'b11;
    int     serial = 0;
    longint cycle = 0;
    bit     active = 1'b0;
    bit     done = 1'b0;
    string  name;

    function automatic void fail(string text);
        errors++;
        if (errors <= 20) $display("ERROR: %s: %s", name, text);
    endfunction

    function automatic atw_ts_t ts_of(logic [TW-1:0] t);
        atw_ts_t ts;
        ts.sec = t[`ATW_TIME_SEC];
        ts.ns = t[`ATW_TIME_NS];
        ts.frac = t[31:16];
        return ts;
    endfunction

    function automatic atw_time_t time_of(logic [TW-1:0] t);
        return atw_time_unpack(t);
    endfunction

    // Register access
    task automatic reg_wr(logic [15:0] addr, logic [31:0] data);
        @(negedge clk);
        reg_valid = 1'b1;
        reg_write = 1'b1;
        reg_addr = addr;
        reg_wdata = data;
        @(negedge clk);
        reg_valid = 1'b0;
        reg_write = 1'b0;
    endtask

    task automatic reg_rd(logic [15:0] addr, output logic [31:0] data);
        @(negedge clk);
        reg_valid = 1'b1;
        reg_write = 1'b0;
        reg_addr = addr;
        @(negedge clk);
        data = edit_rdata | tsu_rdata;
        reg_valid = 1'b0;
    endtask

    // PHY ready, departure phase and multiplier load, set between edges
    int   strobe_delay = -1;
    int   strobe_delay_max = 5;
    bit   strobe_nonzero = 1'b0;
    logic [3:0] strobe_phase;
    int   sof_stall = 0;
    int   used_phase_queue[$];

    always @(negedge clk) begin
        bit take_sof;
        cycle++;
        phase_valid = 1'b0;

        // Ready, with stalls before a start and inside frames
        case (stall_mode)
            0: phy_ready = 1'b1;
            1: phy_ready = ($urandom % 100) < 75;
            default: phy_ready = ($urandom % 100) < 40;
        endcase
        if (phy_valid && phy_sof && sof_stall > 0) begin
            phy_ready = 1'b0;
            sof_stall--;
        end
        take_sof = phy_valid && phy_sof && phy_ready;

        // Departure phase in the sof cycle or up to 5 cycles later
        if (strobe_delay == 0) begin
            phase_valid = 1'b1;
            phase = strobe_phase;
        end
        if (strobe_delay >= 0) strobe_delay--;
        if (take_sof) begin
            int delay;
            int used;
            delay = $urandom % (strobe_delay_max + 1);
            strobe_phase = 4'($urandom);
            if (strobe_nonzero && strobe_phase == 4'd0) strobe_phase = 4'd9;
            used = (delay <= 3) ? int'(strobe_phase) : 0;
            if (delay > 3) n_late_phase++;
            used_phase_queue.push_back(used);
            if (delay == 0) begin
                phase_valid = 1'b1;
                phase = strobe_phase;
                strobe_delay = -1;
            end else begin
                phase_valid = 1'b0;
                strobe_delay = delay - 1;
            end
        end

        // Other multiplier clients
        for (int k = 0; k < NUM_MUL; k++) begin
            if (k == CLIENT) continue;
            case (hog_mode)
                0: hog_valid[k] = 1'b0;
                1: hog_valid[k] = ($urandom % 2) == 0;
                default: hog_valid[k] = 1'b1;
            endcase
            hog_a[k*48 +: 48] = 48'({$urandom, $urandom});
            hog_b[k*32 +: 32] = $urandom;
        end
    end

    // Multiplier wait of the editor
    int wait_count = 0;
    always @(posedge clk) begin
        if (rst_n && mul_req_valid[CLIENT] && !mul_req_ready[CLIENT]) begin
            wait_count <= wait_count + 1;
        end else begin
            wait_count <= 0;
        end
        if (wait_count > max_wait) max_wait <= wait_count;
    end

    // Record when each frame enters the editor
    always @(posedge clk) begin
        if (rst_n && e_valid && e_ready && e_sof) begin
            expect_t x;
            if (entry_queue.size() == 0) begin
                fail("frame entered the editor with nothing expected");
            end else begin
                x = entry_queue.pop_front();
                x.entry = ts_of(local_time);
                x.entry_dom = ts_of(dom_time[x.dom*TW +: TW]);
                expect_queue.push_back(x);
            end
        end
    end

    // Collect PHY TX frames
    atw_bytes_t out_bytes;
    logic [TW-1:0] out_local;
    logic [TW-1:0] out_dom[ND];
    bit out_rec;

    always @(posedge clk) begin
        if (rst_n && phy_valid && phy_ready) begin
            if (phy_sof) begin
                out_bytes.delete();
                out_local = local_time;
                for (int d = 0; d < ND; d++) out_dom[d] = dom_time[d*TW +: TW];
                out_rec = tx_rec_req;
            end
            out_bytes.push_back(phy_data[15:8]);
            if (!(phy_eof && phy_odd)) out_bytes.push_back(phy_data[7:0]);
            if (phy_eof) check_frame();
        end
    end

    // Compare a sent frame with its expectation
    function automatic void check_frame();
        expect_t x;
        atw_bytes_t want;
        atw_ts_t dep_local;
        atw_ts_t dep_dom;
        int used;
        bit ok;
        string why;
        frames_out++;
        if (expect_queue.size() == 0) begin
            fail("frame on PHY TX with nothing expected");
            return;
        end
        x = expect_queue.pop_front();
        used = used_phase_queue.pop_front();
        dep_local = atw_ts_egress(time_of(out_local), atw_ivl_t'(TX_LAT), used);
        if (x.local_frame) begin
            atw_msg_t msg;
            atw_frame_cfg_t cfg;
            msg = x.msg;
            dep_dom = atw_ts_egress(time_of(out_dom[x.dom]), atw_ivl_t'(TX_LAT), used);
            if (x.one_step && x.origin_now) begin
                msg.origin = {dep_dom.sec, 2'b00, dep_dom.ns};
                msg.corr = x.msg.corr + 64'(dep_dom.frac);
                if (x.entry_dom.sec != dep_dom.sec) n_dom_cross++;
                edited++;
            end else if (x.one_step) begin
                atw_ivl_t residence;
                residence = atw_ivl_between(atw_ts_to_fine(dep_local), atw_ts_to_fine(x.ref_ts));
                msg.corr = x.msg.corr + atw_rate_apply(residence, x.ref_rate);
                if (x.ref_ts.sec != dep_local.sec) n_second_cross++;
                edited++;
            end
            cfg = atw_frame_default(ATW_ENC_L2);
            cfg.src_mac = SRC_MAC;
            want = atw_frame_bytes(msg, cfg);
            if (out_rec != !x.one_step) begin
                fail($sformatf("frame %0d: tx_rec_req %0d for one-step %0d", x.serial, out_rec,
                               x.one_step));
            end
        end else begin
            want = x.bytes;
            if (x.edit) begin
                atw_ivl_t residence;
                logic [63:0] corr;
                bit in_range;
                residence = atw_ivl_between(atw_ts_to_fine(dep_local), atw_ts_to_fine(x.ingress));
                in_range = (x.entry.sec == x.ingress.sec || x.entry.sec == x.ingress.sec + 1) &&
                           residence < (atw_ivl_t'(1) <<< 47) && residence >= -(atw_ivl_t'(1) <<< 47);
                for (int k = 0; k < 4; k++) want.pop_back();
                if (!in_range) begin
                    want = x.bytes;
                    skipped++;
                end else begin
                    corr = atw_get(want, x.ptp_offset + 8, 8);
                    corr = corr + atw_rate_apply(residence, x.rate) + (x.add_link ? x.link : 64'd0);
                    for (int k = 0; k < 8; k++) want[x.ptp_offset + 8 + k] = corr[63 - 8*k -: 8];
                    if (x.fix_csum) begin
                        logic [15:0] csum;
                        csum = atw_udp_csum(want, x.ip_first, x.udp_first, x.is_ipv6);
                        want[x.udp_first + 6] = csum[15:8];
                        want[x.udp_first + 7] = csum[7:0];
                        csum_updated++;
                    end
                    if (x.ingress.sec != dep_local.sec) n_second_cross++;
                    edited++;
                    n_transit_edit++;
                    want = atw_fcs_append(want);
                    if (x.fcs_bad) want[want.size() - 4] ^= 8'h01;
                end
            end
        end
        checks++;
        ok = (want.size() == out_bytes.size());
        for (int k = 0; ok && k < want.size(); k++) ok = (want[k] == out_bytes[k]);
        if (!ok) begin
            int first;
            first = -1;
            for (int k = 0; k < want.size() && k < out_bytes.size(); k++) begin
                if (want[k] != out_bytes[k]) begin
                    first = k;
                    break;
                end
            end
            fail($sformatf("frame %0d (%s, edit %0d, one-step %0d, origin %0d): %0d bytes, want %0d, first difference at byte %0d",
                           x.serial, x.local_frame ? "local" : "MAC", x.edit, x.one_step,
                           x.origin_now, out_bytes.size(), want.size(), first));
            if (!x.local_frame && x.edit && errors <= 20) begin
                $display("  rate %0d, correction %h want %h, checksum %h want %h, old checksum %h",
                         x.rate, atw_get(out_bytes, x.ptp_offset + 8, 8),
                         atw_get(want, x.ptp_offset + 8, 8), atw_get(out_bytes, x.udp_first + 6, 2),
                         atw_get(want, x.udp_first + 6, 2), atw_get(x.bytes, x.udp_first + 6, 2));
            end
        end
    endfunction

    // Send a MAC frame on the editor input
    task automatic send_mac(atw_bytes_t bytes);
        int n;
        n = bytes.size();
        for (int k = 0; k < n; k += 2) begin
            @(negedge clk);
            mac_valid = 1'b1;
            mac_sof = (k == 0);
            mac_eof = (k + 2 >= n);
            mac_odd = (k + 1 == n);
            mac_data = {bytes[k], (k + 1 < n) ? bytes[k + 1] : 8'h00};
            @(posedge clk);
            while (!e_ready) @(posedge clk);
        end
        @(negedge clk);
        mac_valid = 1'b0;
        mac_sof = 1'b0;
        mac_eof = 1'b0;
    endtask

    // Insert VLAN tags after the source address
    function automatic atw_bytes_t add_tags(atw_bytes_t frame, int tags);
        atw_bytes_t out;
        for (int k = 0; k < frame.size() - 4; k++) begin
            if (k == 12) begin
                if (tags == 2) begin
                    atw_put(out, `ATW_ETHERTYPE_QINQ, 2);
                    atw_put(out, 16'h6005, 2);
                end
                atw_put(out, `ATW_ETHERTYPE_VLAN, 2);
                atw_put(out, 16'h6006, 2);
            end
            out.push_back(frame[k]);
        end
        return atw_fcs_append(out);
    endfunction

    // One transit or plain MAC frame
    task automatic mac_frame(int force_kind = -1, int force_encap = -1, int force_dom = -1);
        atw_msg_t msg;
        atw_frame_cfg_t cfg;
        atw_bytes_t bytes;
        expect_t x;
        int kind;
        int encap;
        int tags;
        int dom;
        logic [3:0] msg_type;
        atw_ts_t now;
        longint residence_ns;

        kind = (force_kind >= 0) ? force_kind : $urandom % 20;
        msg_type = (kind < 13) ? `ATW_MSG_SYNC : (kind < 16) ? `ATW_MSG_DELAY_REQ :
                   (kind < 18) ? `ATW_MSG_FOLLOW_UP : `ATW_MSG_PDELAY_REQ;
        msg = atw_msg_default(msg_type);
        dom = (force_dom >= 0) ? force_dom : $urandom % 6;
        if (dom < ND) begin
            msg.domain_num = cfg_dom_number[dom*8 +: 8];
            msg.major_sdo = cfg_dom_major_sdo[dom*4 +: 4];
        end else begin
            msg.domain_num = 8'($urandom);
            msg.major_sdo = 4'($urandom);
        end
        msg.corr = {$urandom, $urandom};
        if (($urandom % 3) == 0) msg.corr = 64'($signed(msg.corr[40:0]));
        msg.seq = 16'($urandom);
        msg.src_id = {$urandom, $urandom, 16'($urandom)};
        msg.origin = {$urandom, $urandom, 16'($urandom)};
        encap = (force_encap >= 0) ? force_encap : (force_kind >= 0) ? 3 : $urandom % 5;
        tags = 0;
        cfg = atw_frame_default(ATW_ENC_L2);
        case (encap)
            0: cfg = atw_frame_default(ATW_ENC_L2);
            1: cfg = atw_frame_default(ATW_ENC_VLAN1);
            2: cfg = atw_frame_default(ATW_ENC_VLAN2);
            3: cfg = atw_frame_default(ATW_ENC_IPV4);
            default: cfg = atw_frame_default(ATW_ENC_IPV6);
        endcase
        cfg.auto_addr = 1'b1;
        cfg.hop_limit = 8'd1;
        cfg.udp_zero_csum = (encap == 3) && (($urandom % 5) == 0);
        bytes = atw_frame_bytes(msg, cfg);
        if (encap >= 3 && force_encap < 0) begin
            tags = $urandom % 3;
            if (tags != 0) bytes = add_tags(bytes, tags);
        end

        x = blank;
        x.serial = serial++;
        x.local_frame = 1'b0;
        x.fcs_bad = ($urandom % 16) == 0;
        if (x.fcs_bad) bytes[bytes.size() - 1] ^= 8'h5A;
        x.bytes = bytes;
        x.is_ipv6 = (encap == 4);
        x.ip_first = 14 + 4 * ((encap == 1) ? 1 : (encap == 2) ? 2 : tags);
        x.udp_first = x.ip_first + (x.is_ipv6 ? 40 : 20);
        x.ptp_offset = (encap >= 3) ? x.udp_first + 8 : x.ip_first;
        x.fix_csum = (encap >= 3) && !cfg.udp_zero_csum;

        // Transit sideband
        mac_transit = (force_kind >= 0) || (($urandom % 10) != 0);
        mac_in_port = (force_kind < 0 && ($urandom % 12) == 0) ? 3'd5 : 3'($urandom % NP);
        now = ts_of(local_time);
        case ((force_kind >= 0) ? 9 : $urandom % 10)
            0: residence_ns = 64'd1100000000 + $urandom % 1000000;
            1: residence_ns = -longint'($urandom % 2000);
            2: residence_ns = $urandom % 900000000;
            default: residence_ns = 100 + $urandom % 200000;
        endcase
        x.ingress = atw_fine_to_ts(atw_ts_to_fine(now) -
                                   (atw_fine_t'(residence_ns) <<< 32) - atw_fine_t'($urandom));
        mac_ts = atw_ts_pack(x.ingress);
        x.link = link_delay[mac_in_port*64 +: 64];
        x.rate = 0;
        for (int d = ND - 1; d >= 0; d--) begin
            if (cfg_dom_enable[d] && cfg_dom_number[d*8 +: 8] == msg.domain_num &&
                cfg_dom_major_sdo[d*4 +: 4] == msg.major_sdo) begin
                x.rate = dom_rate_ratio[d*32 +: 32];
            end
        end
        if (mac_transit && mac_in_port < NP) begin
            if (msg_type == `ATW_MSG_SYNC) begin
                x.edit = (encap >= 3) ? (tc_cfg != 2'b00) : tc_cfg[1];
                x.add_link = tc_cfg[1];
            end
            if (msg_type == `ATW_MSG_DELAY_REQ) begin
                x.edit = (encap >= 3) && tc_cfg[0];
            end
        end
        if (!x.edit) x.fix_csum = 1'b0;

        entry_queue.push_back(x);
        send_mac(bytes);
    endtask

    // One frame from the builder
    task automatic local_frame(int force_kind = -1, int force_dom = -1);
        logic [QW-1:0] req;
        logic [`ATW_BODY_W-1:0] body;
        logic [63:0] corr;
        atw_msg_t msg;
        expect_t x;
        int kind;
        int dom;
        atw_ts_t now;

        kind = (force_kind >= 0) ? force_kind : $urandom % 10;
        dom = (force_dom >= 0) ? force_dom : $urandom % ND;
        req = '0;
        body = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        x = blank;
        x.serial = serial++;
        x.local_frame = 1'b1;
        x.dom = dom;
        now = ts_of(local_time);

        req[`ATW_Q_DOM] = dom[1:0];
        req[`ATW_Q_DOMAIN_NUM] = cfg_dom_number[dom*8 +: 8];
        req[`ATW_Q_MAJOR_SDO] = (kind >= 7) ? `ATW_SDO_CMLDS : `ATW_SDO_GPTP;
        req[`ATW_Q_MINOR_SDO] = 8'd0;
        req[`ATW_Q_SEQ] = 16'($urandom);
        req[`ATW_Q_FLAGS] = 16'h0208;
        corr = (($urandom % 2) == 0) ? 64'($urandom) : {$urandom, $urandom};
        req[`ATW_Q_LOG_INT] = 8'hF3;
        req[`ATW_Q_HAS_BODY] = 1'b1;
        req[`ATW_Q_REF] = atw_ts_pack(atw_fine_to_ts(atw_ts_to_fine(now) -
                                      (atw_fine_t'(200 + $urandom % 300000) <<< 32) -
                                      atw_fine_t'($urandom)));
        req[`ATW_Q_RATE] = (($urandom % 4) == 0) ? $urandom :
                           32'($signed(($urandom % 440000000)) - 220000000);

        msg = atw_msg_default(`ATW_MSG_SYNC);
        if (kind < 3) begin
            // grandmaster one-step Sync
            req[`ATW_Q_ONE_STEP] = 1'b1;
            req[`ATW_Q_ORIGIN_NOW] = 1'b1;
            x.one_step = 1'b1;
            x.origin_now = 1'b1;
            n_origin_now++;
        end else if (kind < 6) begin
            // relayed one-step Sync
            req[`ATW_Q_ONE_STEP] = 1'b1;
            x.one_step = 1'b1;
            n_one_step++;
        end else if (kind < 7) begin
            // two-step Sync, whose origin is zero
            x.one_step = 1'b0;
            body[`ATW_B_ORIGIN] = 80'd0;
        end else begin
            // one-step Pdelay_Resp, REF is t2 with the fraction cleared
            msg = atw_msg_default(`ATW_MSG_PDELAY_RESP);
            req[`ATW_Q_ONE_STEP] = 1'b1;
            req[`ATW_Q_RATE] = 32'd0;
            req[`ATW_Q_REF] = (req[`ATW_Q_REF] >> 16) << 16;
            x.one_step = 1'b1;
            n_one_step++;
        end
        x.ref_ts = atw_ts_unpack(req[`ATW_Q_REF]);
        x.ref_rate = req[`ATW_Q_RATE];

        msg.major_sdo = req[`ATW_Q_MAJOR_SDO];
        msg.domain_num = req[`ATW_Q_DOMAIN_NUM];
        msg.minor_sdo = 8'd0;
        msg.flags = req[`ATW_Q_FLAGS];
        msg.flags[`ATW_FLAG_TWO_STEP] = (msg.msg_type == `ATW_MSG_SYNC) && !x.one_step;
        msg.corr = corr;
        msg.src_id = {CLOCK_ID, 16'd1};
        msg.seq = req[`ATW_Q_SEQ];
        msg.log_int = req[`ATW_Q_LOG_INT];
        if (msg.msg_type == `ATW_MSG_SYNC) begin
            msg.control = 8'h00;
            msg.fu_tlv = x.one_step;
            msg.origin = x.one_step ? body[`ATW_B_ORIGIN] : 80'd0;
            if (x.origin_now) msg.origin = 80'd0;
            msg.csro = body[`ATW_B_CSRO];
            msg.gm_tbi = body[`ATW_B_GM_TBI];
            msg.gm_phase = body[`ATW_B_GM_PHASE];
            msg.gm_freq = body[`ATW_B_GM_FREQ];
        end else begin
            msg.control = 8'h05;
            msg.origin = body[`ATW_B_PD_TS];
            msg.req_id = body[`ATW_B_PD_REQ_ID];
        end
        x.msg = msg;

        entry_queue.push_back(x);

        // Write the body, then hand the request to the builder
        @(negedge clk);
        while (stg_busy) @(negedge clk);
        stg_load = 1'b1;
        stg_line = (msg.msg_type == `ATW_MSG_SYNC) ? `ATW_TXQ_SYNC : `ATW_TXQ_PD_RESP;
        stg_origin_now = req[`ATW_Q_ORIGIN_NOW];
        stg_body = body;
        stg_corr = corr;
        @(negedge clk);
        stg_load = 1'b0;
        while (!store_full[stg_line]) @(negedge clk);
        sel_local = 1'b1;
        bld_s_valid = 1'b1;
        bld_s_line = stg_line;
        bld_s_req = req;
        @(posedge clk);
        while (!bld_s_ready) @(posedge clk);
        @(negedge clk);
        bld_s_valid = 1'b0;
        @(posedge clk);
        while (!(bld_valid && bld_eof && e_ready)) @(posedge clk);
        @(negedge clk);
        sel_local = 1'b0;
    endtask

    // Wait until a clock is the given number of cycles before its next second
    task automatic near_second(int dom, int cycles);
        logic [TW-1:0] t;
        forever begin
            @(negedge clk);
            t = (dom < 0) ? local_time : dom_time[dom*TW +: TW];
            if (32'd1000000000 - {2'b00, t[`ATW_TIME_NS]} <= 32'(cycles * 13)) break;
        end
    endtask

    // Meet the multiplier request of a two-tag layer-2 Sync with its own sof
    task automatic rate_sof_corner();
        int lead;
        for (int round = 0; round < CORNER_ROUNDS; round++) begin
            drain();
            hog_mode = 1 + round % 2;
            stall_mode = (round / 2) % 2;
            $display("%s: rate corner round %0d, multiplier load %0d, PHY stalls %0d, %0d errors",
                     name, round, hog_mode, stall_mode, errors);

            // Sweep the stall of the Sync start across the request
            for (int stall = 0; stall <= NUM_MUL + 8; stall++) begin
                // Lead with a frame whose request may still hold the multiplier port
                lead = (round + stall) % 4;
                case (lead)
                    0: mac_frame(0, 2, stall % 3);
                    1: mac_frame(0, 3, stall % 3);
                    2: local_frame(3 + stall % 3, stall % ND);
                    default: mac_frame((stall % 2 == 0) ? 13 : 18, 2, stall % 3);
                endcase
                sof_stall = stall;
                if (sof_stall != 0) n_stalled++;
                mac_frame(0, 2, (round + stall) % 3);
                if ((stall % 4) == 3) mac_frame(0, 3, round % 3);
            end
        end
        drain();
    endtask

    // Sweep the answer to layer-2 transit Syncs across the cycles after their sof, so that it
    // also lands in the cycle the rate unit adds the departure phase
    task automatic phase_owed_corner();
        reg_wr(EDIT_BASE + 16'h00, {30'd0, 2'b11});
        strobe_delay_max = 3;
        strobe_nonzero = 1'b1;
        for (int delay = 0; delay <= RSP_DELAY_MAX; delay++) begin
            drain();
            repeat (RSP_DELAY_MAX + 1) @(negedge clk);
            rsp_delay = delay;
            $display("%s: phase corner, multiplier answer %0d cycles late, %0d errors", name, delay, errors);

            // Untagged, one tag and two tags, under each multiplier load
            for (int round = 0; round < PHASE_ROUNDS; round++) begin
                hog_mode = round % 3;
                stall_mode = round / 3;
                for (int layout = 0; layout < 3; layout++) begin
                    mac_frame(0, layout, (round + layout) % 3);
                end
            end
        end
        drain();
        repeat (RSP_DELAY_MAX + 1) @(negedge clk);
        rsp_delay = 0;
        strobe_delay_max = 5;
        strobe_nonzero = 1'b0;
        reg_wr(EDIT_BASE + 16'h00, {30'd0, tc_cfg});
    endtask

    // Wait until every frame has left
    task automatic drain();
        int guard;
        guard = 0;
        while ((expect_queue.size() != 0 || entry_queue.size() != 0) && guard < 20000) begin
            @(posedge clk);
            guard++;
        end
        if (guard >= 20000) fail("frames did not leave the editor");
    endtask

    initial begin : run
        int seed;
        bit corner;
        logic [31:0] value;
        name = $sformatf("edit, %0d ports", NP);
        corner = $test$plusargs("RATE_SOF");
        active = corner || (NP == 4);
        if (!active) begin
            done = 1'b1;
            disable run;
        end
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));

        // LocalClock and domain clocks near a second boundary
        local_time = {48'd1000, 30'd999925000, 32'd0};
        for (int d = 0; d < ND; d++) begin
            dom_time[d*TW +: TW] = {48'd1700000000 + 48'(d), 30'(999975000 - d * 37500), 32'd0};
        end
        cfg_dom_enable = 4'b0111;
        cfg_dom_number = {8'd3, 8'd20, 8'd1, 8'd0};
        cfg_dom_major_sdo = {4'd1, 4'd2, 4'd1, 4'd1};
        dom_rate_ratio = {32'h8000_0000, 32'sd190000000, -32'sd123456789, 32'sd220000000};
        for (int p = 0; p < NP; p++) link_delay[p*64 +: 64] = 64'(6553600 + p * 1234567);

        repeat (10) @(posedge clk);
        rst_n = 1'b1;
        repeat (4) @(posedge clk);
        reg_wr(TSU_BASE + 16'h08, TX_LAT);
        reg_wr(EDIT_BASE + 16'h00, {30'd0, tc_cfg});
        $display("%s: configured, TX_LAT %0d, TC_CFG %0d", name, TX_LAT, tc_cfg);

        // Edits across a second of a domain clock and of the LocalClock
        near_second(0, 13);
        local_frame(0, 0);
        near_second(1, 4);
        local_frame(1, 1);
        near_second(-1, 10);
        local_frame(4, 2);
        mac_frame(0);
        drain();
        $display("%s: rollover frames done, %0d errors", name, errors);

        for (int n = 0; n < (corner ? 0 : FRAMES); n++) begin
            // Change the load, stalls and transparent-clock mode in groups
            if (n % 100 == 0) begin
                drain();
                hog_mode = (n / 100) % 3;
                stall_mode = (n / 300) % 3;
                tc_cfg = (n % 400 == 200) ? 2'b01 : (n % 400 == 300) ? 2'b10 : 2'b11;
                reg_wr(EDIT_BASE + 16'h00, {30'd0, tc_cfg});
                $display("%s: frame %0d, multiplier load %0d, PHY stalls %0d, TC_CFG %0d, %0d errors",
                         name, n, hog_mode, stall_mode, tc_cfg, errors);
            end
            sof_stall = (($urandom % 5) == 0) ? $urandom % 40 : 0;
            if (sof_stall != 0) n_stalled++;
            if (($urandom % 3) == 0) local_frame();
            else mac_frame();
            repeat ($urandom % 3) @(negedge clk);
        end
        if (!corner) phase_owed_corner();
        if (corner) rate_sof_corner();
        drain();

        // Counters
        reg_rd(EDIT_BASE + 16'h10, value);
        if (value != edited) fail($sformatf("EDITED %0d, want %0d", value, edited));
        reg_rd(EDIT_BASE + 16'h14, value);
        if (value != csum_updated) fail($sformatf("CSUM_UPDATED %0d, want %0d", value, csum_updated));
        reg_rd(EDIT_BASE + 16'h18, value);
        if (value != skipped) fail($sformatf("EDIT_SKIPPED %0d, want %0d", value, skipped));

        $display("%s: %0d frames checked, %0d transit edits, %0d one-step, %0d origin-now",
                 name, checks, n_transit_edit, n_one_step, n_origin_now);
        $display("%s: %0d skipped, %0d checksums, %0d across a LocalClock second, %0d across a domain second",
                 name, skipped, csum_updated, n_second_cross, n_dom_cross);
        $display("%s: %0d late phases, %0d stalled starts, longest multiplier wait %0d cycles (bound %0d)",
                 name, n_late_phase, n_stalled, max_wait, NUM_MUL - 1);
        if (max_wait > NUM_MUL - 1) fail("multiplier wait above the stated bound");
        if (max_wait < NUM_MUL - 2) fail("the multiplier load did not make the editor wait");
        if (n_second_cross == 0 || n_dom_cross == 0) fail("no edit across a second boundary");
        if (checks != serial) fail($sformatf("%0d frames checked of %0d", checks, serial));

        // Report the rate corner
        $display("%s: multiplier request against its sof, %0d one cycle before, %0d in the same cycle, %0d one cycle after",
                 name, dut.u_rate.u_atw_edit_rate_chk.issue_before_sof_count,
                 dut.u_rate.u_atw_edit_rate_chk.issue_at_sof_count,
                 dut.u_rate.u_atw_edit_rate_chk.issue_after_sof_count);
        $display("%s: nearest request before its sof %0d cycles, after it %0d cycles (0 for none)",
                 name, dut.u_rate.u_atw_edit_rate_chk.nearest_before,
                 dut.u_rate.u_atw_edit_rate_chk.nearest_after);
        if (corner && dut.u_rate.u_atw_edit_rate_chk.issue_at_sof_count == 0) begin
            fail("no multiplier request in the cycle of its sof");
        end
        for (int k = 0; k < OFFSETS; k++) begin
            $display("%s: %0d products %0d cycles after their sof", name,
                     dut.u_rate.u_atw_edit_rate_chk.product_offset_count[k], k);
        end
        $display("%s: %0d products before their sof, %0d products in the cycle of their phase",
                 name, dut.u_rate.u_atw_edit_rate_chk.product_before_sof_count,
                 dut.u_rate.u_atw_edit_rate_chk.product_owes_phase_count);
        if (!corner && dut.u_rate.u_atw_edit_rate_chk.product_owes_phase_count == 0) begin
            fail("no multiplier product in the cycle of its departure phase");
        end
        $display("%s: %0d ingress timestamps checked, %0d ingress sof in the cycle of an egress sof",
                 name, rx_checked, rx_same_cycle);
        if (rx_checked == 0 || rx_same_cycle == 0) fail("no ingress frame met an egress frame");
        $display("%s: done, %0d errors", name, errors);
        done = 1'b1;
    end

    initial begin
        repeat (WATCHDOG) @(posedge clk);
        if (active) begin
            $display("TEST FAILED: watchdog of %s", name);
            $finish;
        end
    end

endmodule

module tb_edit;

    tb_edit_bench #(.NP(4)) u_ports4 ();
    tb_edit_bench #(.NP(8)) u_ports8 ();

    // Wait for both benches, of which only the first runs without +RATE_SOF
    initial begin
        int errors;
        wait (u_ports4.done && u_ports8.done);
        errors = u_ports4.errors + u_ports8.errors;
        if (errors == 0) $display("TEST PASSED");
        else $display("TEST FAILED: %0d errors", errors);
        $finish;
    end

endmodule
