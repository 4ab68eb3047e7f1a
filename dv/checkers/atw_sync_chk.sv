// Sync engine checker

`include "atw_defs.vh"

module atw_sync_chk #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_PORTS-1:0]                  port_rst,
    input logic [NUM_DOMAINS-1:0]                dom_rst,
    input logic [NUM_DOMAINS*`ATW_EPOCH_W-1:0]   dom_epoch,
    input logic [NUM_DOMAINS*`ATW_EPOCH_W-1:0]   dom_step_epoch,
    input logic [NUM_PORTS-1:0]                  desc_valid,
    input logic [NUM_PORTS-1:0]                  desc_grant,
    input logic [NUM_PORTS-1:0]                  rec_valid,
    input logic [NUM_PORTS-1:0]                  rec_ready,
    input logic [NUM_PORTS-1:0]                  sync_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]     sync_data,
    input logic [NUM_PORTS-1:0]                  sync_ready,
    input logic [NUM_PORTS-1:0]                  fu_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]     fu_data,
    input logic [NUM_PORTS-1:0]                  fu_ready,
    input logic                                  mul_req_valid,
    input logic                                  mul_req_ready,
    input logic [`ATW_MUL_A_W-1:0]               mul_req_a,
    input logic [`ATW_MUL_B_W-1:0]               mul_req_b,
    input logic [`ATW_ARITH_TAG_W-1:0]           mul_req_tag,
    input logic                                  mul_rsp_valid,
    input logic [`ATW_ARITH_TAG_W-1:0]           mul_rsp_tag,
    input logic                                  smp_valid,
    input logic [`ATW_SMP_W-1:0]                 smp_data,
    input logic                                  smp_ready,
    input logic                                  item_valid,
    input logic                                  item_ready,
    input logic [4:0]                            item_kind,
    input logic [2:0]                            work_req
);

    localparam QW = `ATW_TXREQ_W;
    localparam EW = `ATW_EPOCH_W;
    localparam NUM_TAGS = 1 << `ATW_ARITH_TAG_W;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Pops only of valid items
    assert property ((desc_grant & ~desc_valid) == '0)
        else $error("atw_sync: descriptor granted while not valid");
    assert property ($onehot0(rec_ready))
        else $error("atw_sync: record pop offered to more than one port");
    // Longest job J, five front end classes, and the waits they give
    localparam JOB_MAX = 3 * NUM_PORTS + 38;
    localparam NUM_CLASSES = 5;
    localparam DESC_READ = 24;
    localparam WORK_WAIT_MAX = NUM_CLASSES * JOB_MAX + DESC_READ;
    // A record is offered one cycle after the landing buffer makes room
    localparam REC_WAIT_MAX = NUM_PORTS * WORK_WAIT_MAX + 1;

    logic [11:0] rec_wait [NUM_PORTS];
    logic [11:0] work_wait [3];
    logic [2:0]  work_taken;
    logic [7:0]  job_length;

    assign work_taken = (item_valid && item_ready) ? item_kind[4:2] : 3'b000;

    always_ff @(posedge clk) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
            if (!rst_n || !rec_valid[i] || rec_ready[i]) begin
                rec_wait[i] <= '0;
            end else if (rec_wait[i] != 12'hFFF) begin
                rec_wait[i] <= rec_wait[i] + 12'd1;
            end
        end
        for (int k = 0; k < 3; k++) begin
            if (!rst_n || !work_req[k] || work_taken[k]) begin
                work_wait[k] <= '0;
            end else if (work_wait[k] != 12'hFFF) begin
                work_wait[k] <= work_wait[k] + 12'd1;
            end
        end
        if (!rst_n || item_ready) begin
            job_length <= '0;
        end else if (job_length != 8'hFF) begin
            job_length <= job_length + 8'd1;
        end
    end

    // A job ends within J cycles of the one in which its item was taken
    assert property (job_length < JOB_MAX)
        else $error("atw_sync: job ran longer than %0d cycles", JOB_MAX);

    // A work source is taken within one turn of the classes with a descriptor
    // read, C x J + 24 cycles. The wait restarts when its item is taken,
    // because a source with more due entries keeps its request set.
    genvar k;
    generate
        for (k = 0; k < 3; k = k + 1) begin : g_work_wait
            assert property (work_wait[k] <= WORK_WAIT_MAX)
                else $error("atw_sync: work source %0d waited more than %0d cycles", k, WORK_WAIT_MAX);
        end
    endgenerate

    genvar w;
    generate
        for (w = 0; w < NUM_PORTS; w = w + 1) begin : g_rec_wait
            assert property (rec_wait[w] <= REC_WAIT_MAX)
                else $error("atw_sync: record on port %0d waited more than %0d cycles", w, REC_WAIT_MAX);
        end
    endgenerate

    assert property ($onehot0(desc_grant))
        else $error("atw_sync: more than one descriptor granted in a cycle");

    // Compare the TX requests with their last values outside the properties.
    // A property that names a request bus copies all of it at every sampling
    // point, and Verilator folds plain flags back into the bus unless they
    // are public.
    logic [NUM_PORTS*QW-1:0] sync_data_prev;
    logic [NUM_PORTS*QW-1:0] fu_data_prev;
    logic [NUM_PORTS-1:0]    sync_same /*verilator public_flat_rd*/;
    logic [NUM_PORTS-1:0]    fu_same   /*verilator public_flat_rd*/;

    always_ff @(posedge clk) begin
        sync_data_prev <= sync_data;
        fu_data_prev   <= fu_data;
    end

    always_comb begin
        for (int i = 0; i < NUM_PORTS; i++) begin
            sync_same[i] = sync_data[i*QW+:QW] == sync_data_prev[i*QW+:QW];
            fu_same[i]   = fu_data[i*QW+:QW] == fu_data_prev[i*QW+:QW];
        end
    end

    // TX requests hold until taken, a port reset withdraws them
    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            assert property ((sync_valid[p] && !sync_ready[p] && !port_rst[p])
                             |=> port_rst[p] || (sync_valid[p] && sync_same[p]))
                else $error("atw_sync: Sync request on port %0d changed before ready", p);
            assert property ((fu_valid[p] && !fu_ready[p] && !port_rst[p])
                             |=> port_rst[p] || (fu_valid[p] && fu_same[p]))
                else $error("atw_sync: Follow_Up request on port %0d changed before ready", p);
        end
    endgenerate

    // One-step Sync requests carry twoStepFlag clear, two-step ones set and no edit
    logic [15:0] sync_flags [NUM_PORTS];

    // Take the flag bits out of the requests for the properties below
    logic [NUM_PORTS-1:0] sync_one_step   /*verilator public_flat_rd*/;
    logic [NUM_PORTS-1:0] sync_two_step   /*verilator public_flat_rd*/;
    logic [NUM_PORTS-1:0] sync_origin_now /*verilator public_flat_rd*/;
    logic [NUM_PORTS-1:0] fu_one_step     /*verilator public_flat_rd*/;

    always_comb begin
        logic [QW-1:0] word;
        for (int i = 0; i < NUM_PORTS; i++) begin
            word = sync_data[i*QW+:QW];
            sync_flags[i] = word[`ATW_Q_FLAGS];
            sync_one_step[i] = word[`ATW_Q_ONE_STEP];
            sync_two_step[i] = sync_flags[i][`ATW_FLAG_TWO_STEP];
            sync_origin_now[i] = word[`ATW_Q_ORIGIN_NOW];
            fu_one_step[i] = fu_data[i*QW+`ATW_Q_ONE_STEP];
        end
    end

    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_one_step
            assert property (sync_valid[p] |-> (sync_one_step[p] != sync_two_step[p]))
                else $error("atw_sync: Sync request on port %0d has one-step and twoStepFlag alike", p);
            assert property (sync_valid[p] && sync_origin_now[p] |-> sync_one_step[p])
                else $error("atw_sync: origin-now request on port %0d is not one-step", p);
            assert property (fu_valid[p] |-> !fu_one_step[p])
                else $error("atw_sync: Follow_Up request on port %0d marked one-step", p);
        end
    endgenerate

    // Multiplier requests hold until taken, one per tag
    assert property ((mul_req_valid && !mul_req_ready)
                     |=> mul_req_valid && $stable(mul_req_a) && $stable(mul_req_b) && $stable(mul_req_tag))
        else $error("atw_sync: multiply request changed before ready");

    logic [NUM_TAGS-1:0] mul_open;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            mul_open <= '0;
        end else begin
            if (mul_rsp_valid) mul_open[mul_rsp_tag] <= 1'b0;
            if (mul_req_valid && mul_req_ready) mul_open[mul_req_tag] <= 1'b1;
        end
    end

    // Look up the requested tag outside the property, which then samples one
    // public flag and not the tag vector
    logic mul_tag_open /*verilator public_flat_rd*/;

    assign mul_tag_open = mul_open[mul_req_tag];

    assert property ((mul_req_valid && mul_req_ready) |-> !mul_tag_open)
        else $error("atw_sync: second multiply issued on tag %h", mul_req_tag);

    // A sample leaves with a stale step or domain epoch only in the cycle its epoch moves,
    // because the sample register is offered as it stands and the servo drops it
    logic [`ATW_DOM_W-1:0] smp_dom /*verilator public_flat_rd*/;
    logic [EW-1:0]         step_now;
    logic [EW-1:0]         epoch_now;

    // Check the sample fields outside the properties, which then sample
    // public flags and not the whole sample
    logic [`ATW_SMP_W-1:0] smp_data_prev;
    logic                  smp_step_ok  /*verilator public_flat_rd*/;
    logic                  smp_epoch_ok /*verilator public_flat_rd*/;
    logic                  smp_ns_ok    /*verilator public_flat_rd*/;
    logic                  smp_same     /*verilator public_flat_rd*/;

    always_ff @(posedge clk) smp_data_prev <= smp_data;

    assign smp_dom      = smp_data[`ATW_S_DOM];
    assign step_now     = dom_step_epoch[smp_dom*EW +: EW];
    assign epoch_now    = dom_epoch[smp_dom*EW +: EW];
    assign smp_step_ok  = smp_data[`ATW_S_STEP_EPOCH] == step_now;
    assign smp_epoch_ok = smp_data[`ATW_S_DOM_EPOCH] == epoch_now;
    assign smp_ns_ok    = smp_data[61:32] < 30'd1000000000;
    assign smp_same     = smp_data == smp_data_prev;

    assert property ((smp_valid && smp_ready) |-> smp_step_ok || !$stable(dom_step_epoch))
        else $error("atw_sync: sample sent with stale step epoch");
    assert property ((smp_valid && smp_ready)
                     |-> (smp_epoch_ok && !dom_rst[smp_dom]) || !$stable(dom_epoch))
        else $error("atw_sync: sample sent with stale domain epoch");
    assert property ((smp_valid && smp_ready) |-> smp_ns_ok)
        else $error("atw_sync: sample nanoseconds out of range");

    // A waiting sample holds unless its domain was stepped or reset
    assert property ((smp_valid && !smp_ready)
                     |=> (smp_valid && smp_same) || !$stable(dom_step_epoch)
                         || !$stable(dom_epoch) || (dom_rst != '0))
        else $error("atw_sync: sample changed before ready");

endmodule

bind atw_sync atw_sync_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_atw_sync_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_rst      (port_rst_reg),
    .dom_rst       (dom_rst),
    .dom_epoch     (dom_epoch),
    .dom_step_epoch(dom_step_epoch),
    .desc_valid    (desc_valid),
    .desc_grant    (desc_grant),
    .rec_valid     (rec_valid),
    .rec_ready     (rec_ready),
    .sync_valid    (sync_valid),
    .sync_data     (sync_data),
    .sync_ready    (sync_ready),
    .fu_valid      (fu_valid),
    .fu_data       (fu_data),
    .fu_ready      (fu_ready),
    .mul_req_valid (mul_req_valid),
    .mul_req_ready (mul_req_ready),
    .mul_req_a     (mul_req_a),
    .mul_req_b     (mul_req_b),
    .mul_req_tag   (mul_req_tag),
    .mul_rsp_valid (mul_rsp_valid),
    .mul_rsp_tag   (mul_rsp_tag),
    .smp_valid     (smp_valid),
    .smp_data      (smp_data),
    .smp_ready     (smp_ready),
    .item_valid    (item_valid),
    .item_ready    (item_ready),
    .item_kind     (item_kind),
    .work_req      (work_req)
);

// Record store checker
module atw_sync_store_chk #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter PORT_INDEX_W = 2,
    parameter DOM_INDEX_W  = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NUM_PORTS-1:0]                port_rst,
    input logic [NUM_DOMAINS-1:0]              dom_rst,
    input logic                                start,
    input logic                                start_entry,
    input logic                                start_slave,
    input logic                                start_context,
    input logic [DOM_INDEX_W-1:0]              start_dom,
    input logic [PORT_INDEX_W-1:0]             start_port,
    input logic                                loaded,
    input logic                                rec_write,
    input logic [DOM_INDEX_W-1:0]              rec_dom,
    input logic [PORT_INDEX_W-1:0]             rec_port,
    input logic                                accept,
    input logic                                publish,
    input logic [DOM_INDEX_W-1:0]              pub_dom,
    input logic                                read_issue,
    input logic                                write_issue,
    input logic [6:0]                          dirty,
    input logic [NUM_DOMAINS*NUM_PORTS-1:0]    entry_valid,
    input logic [NUM_DOMAINS-1:0]              slave_valid,
    input logic [NUM_DOMAINS-1:0]              context_valid,
    input logic [DOM_INDEX_W-1:0]              slave_dom,
    input logic [DOM_INDEX_W-1:0]              context_dom,
    input logic [`ATW_TS_W-1:0]                entry_ts,
    input logic [`ATW_PORTID_W-1:0]            slave_src,
    input logic [`ATW_TS_W-1:0]                slave_t_local,
    input logic [`ATW_IVL_W-1:0]               slave_corr,
    input logic [`ATW_WTS_W-1:0]               context_origin,
    input logic [`ATW_IVL_W-1:0]               context_corr,
    input logic [`ATW_TS_W-1:0]                context_ref
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NDP = NUM_DOMAINS * NUM_PORTS;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // A read never meets a write-back, so memory is never older than a read needs
    assert property (read_issue |-> (dirty == '0) && !write_issue)
        else $error("atw_sync_store: record read issued with a write-back due");

    // Core reset leaves every record invalid
    assert property ($rose(rst_n) |-> (entry_valid == '0) && (slave_valid == '0) && (context_valid == '0))
        else $error("atw_sync_store: a record is valid after core reset");

    // A reset of the record's port or domain clears its valid bit
    genvar d;
    genvar p;
    generate
        for (d = 0; d < ND; d = d + 1) begin : g_dom
            assert property (dom_rst[d] |=> !slave_valid[d] && !context_valid[d])
                else $error("atw_sync_store: domain %0d record valid after its reset", d);
            for (p = 0; p < NP; p = p + 1) begin : g_port
                assert property ((port_rst[p] || dom_rst[d]) |=> !entry_valid[d*NP+p])
                    else $error("atw_sync_store: entry of domain %0d port %0d valid after reset", d, p);
            end
        end
    endgenerate

    // Track each record from the resets and the job writes alone: a record reset
    // since its last job write must read as its reset value, bypass included
    logic [NDP-1:0] entry_cleared;
    logic [ND-1:0]  slave_cleared;
    logic [ND-1:0]  context_cleared;
    logic           load_open;
    logic           load_entry;
    logic           load_slave;
    logic           load_context;
    logic [31:0]    load_dom;
    logic [31:0]    load_port;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            entry_cleared   <= '1;
            slave_cleared   <= '1;
            context_cleared <= '1;
            load_open       <= 1'b0;
        end else begin
            if (rec_write) entry_cleared[int'(rec_dom) * NP + int'(rec_port)] <= 1'b0;
            if (accept) slave_cleared[slave_dom] <= 1'b0;
            if (publish) context_cleared[pub_dom] <= 1'b0;
            for (int i = 0; i < ND; i++) begin
                if (dom_rst[i]) begin
                    slave_cleared[i]   <= 1'b1;
                    context_cleared[i] <= 1'b1;
                end
                for (int j = 0; j < NP; j++) begin
                    if (dom_rst[i] || port_rst[j]) entry_cleared[i*NP+j] <= 1'b1;
                end
            end
            if (start) begin
                load_open    <= 1'b1;
                load_entry   <= start_entry;
                load_slave   <= start_slave;
                load_context <= start_context;
                load_dom     <= 32'(start_dom);
                load_port    <= 32'(start_port);
            end else if (loaded) begin
                load_open <= 1'b0;
            end
        end
    end

    logic entry_zero_due   /*verilator public_flat_rd*/;
    logic slave_zero_due   /*verilator public_flat_rd*/;
    logic context_zero_due /*verilator public_flat_rd*/;
    logic entry_zero       /*verilator public_flat_rd*/;
    logic slave_zero       /*verilator public_flat_rd*/;
    logic context_zero     /*verilator public_flat_rd*/;

    assign entry_zero_due   = load_open && loaded && load_entry && entry_cleared[load_dom * NP + load_port];
    assign slave_zero_due   = load_open && loaded && load_slave && slave_cleared[load_dom];
    assign context_zero_due = load_open && loaded && load_context && context_cleared[load_dom];
    assign entry_zero       = entry_ts == '0;
    assign slave_zero       = (slave_src == '0) && (slave_t_local == '0) && (slave_corr == '0);
    assign context_zero     = (context_origin == '0) && (context_corr == '0) && (context_ref == '0);

    assert property (entry_zero_due |-> entry_zero)
        else $error("atw_sync_store: relay entry reset since its last write did not read as zero");
    assert property (slave_zero_due |-> slave_zero)
        else $error("atw_sync_store: slave record reset since its last write did not read as zero");
    assert property (context_zero_due |-> context_zero)
        else $error("atw_sync_store: upstream context reset since its last write did not read as zero");

    // A valid bit rises only for a record whose port and domain were not reset
    // since the job that wrote it started
    logic [NDP-1:0] entry_reset_seen;
    logic [ND-1:0]  slave_reset_seen;
    logic [ND-1:0]  context_reset_seen;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            entry_reset_seen   <= '0;
            slave_reset_seen   <= '0;
            context_reset_seen <= '0;
        end else begin
            if (start && start_entry) entry_reset_seen[int'(start_dom) * NP + int'(start_port)] <= 1'b0;
            if (start && start_slave) slave_reset_seen[start_dom] <= 1'b0;
            if (start && start_context) context_reset_seen[start_dom] <= 1'b0;
            if (rec_write) entry_reset_seen[int'(rec_dom) * NP + int'(rec_port)] <= 1'b0;
            if (publish) context_reset_seen[pub_dom] <= 1'b0;
            for (int i = 0; i < ND; i++) begin
                if (dom_rst[i]) begin
                    slave_reset_seen[i]   <= 1'b1;
                    context_reset_seen[i] <= 1'b1;
                end
                for (int j = 0; j < NP; j++) begin
                    if (dom_rst[i] || port_rst[j]) entry_reset_seen[i*NP+j] <= 1'b1;
                end
            end
        end
    end

    generate
        for (d = 0; d < ND; d = d + 1) begin : g_dom_set
            assert property ($rose(slave_valid[d]) |-> !$past(slave_reset_seen[d]))
                else $error("atw_sync_store: domain %0d slave record set valid by a job older than its reset", d);
            assert property ($rose(context_valid[d]) |-> !$past(context_reset_seen[d]))
                else $error("atw_sync_store: domain %0d context set valid by a job older than its reset", d);
            for (p = 0; p < NP; p = p + 1) begin : g_port_set
                assert property ($rose(entry_valid[d*NP+p]) |-> !$past(entry_reset_seen[d*NP+p]))
                    else $error("atw_sync_store: entry of domain %0d port %0d set valid by a job older than its reset",
                                d, p);
            end
        end
    endgenerate

    // A whole-record write never replaces a record whose write-back is still due
    assert property (publish |-> (dirty[6:4] == '0) || (context_dom == pub_dom))
        else $error("atw_sync_store: context published over a pending write-back");

endmodule

bind atw_sync_store atw_sync_store_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .PORT_INDEX_W(PORT_INDEX_W),
    .DOM_INDEX_W (DOM_INDEX_W)
) u_atw_sync_store_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_rst      (port_rst),
    .dom_rst       (dom_rst),
    .start         (start),
    .start_entry   (start_entry),
    .start_slave   (start_slave),
    .start_context (start_context),
    .start_dom     (start_dom),
    .start_port    (start_port),
    .loaded        (loaded),
    .rec_write     (rec_write),
    .rec_dom       (rec_dom),
    .rec_port      (rec_port),
    .accept        (accept),
    .publish       (publish),
    .pub_dom       (pub_dom),
    .read_issue    (read_issue),
    .write_issue   (write_issue),
    .dirty         (dirty_reg),
    .entry_valid   (entry_valid_reg),
    .slave_valid   (slave_valid_reg),
    .context_valid (context_valid_reg),
    .slave_dom     (slave_dom_reg),
    .context_dom   (context_dom_reg),
    .entry_ts      (entry_ts),
    .slave_src     (slave_src),
    .slave_t_local (slave_t_local),
    .slave_corr    (slave_corr),
    .context_origin(context_origin),
    .context_corr  (context_corr),
    .context_ref   (context_ref)
);
