// BMCA unit testbench

`timescale 1ns / 1ps
`include "atw_defs.vh"

module tb_bmca;

    import atw_ref_pkg::*;

    localparam NP = 4;
    localparam ND = 2;
    localparam EW = `ATW_EPOCH_W;
    localparam DW = `ATW_DA_W;
    localparam QW = `ATW_TXREQ_W;
    localparam WATCHDOG = 600_000;

    localparam [63:0] OWN_ID = 64'h0011_22FF_FE33_4455;
    localparam [63:0] GM_ID = 64'hA1B2_C3FF_FED4_E5F6;
    localparam [63:0] NEIGHBOR_ID = 64'h0A0B_0CFF_FE0D_0E0F;
    localparam [63:0] LOW_ID = 64'h0001_02FF_FE03_0405;

    // Register offsets inside a domain block
    localparam [15:0] R_BMCA_CFG      = 16'h00;
    localparam [15:0] R_PRIORITY      = 16'h04;
    localparam [15:0] R_QUALITY       = 16'h08;
    localparam [15:0] R_PORT_ROLE     = 16'h0C;
    localparam [15:0] R_ANN_INTERVAL  = 16'h10;
    localparam [15:0] R_ANN_LOG       = 16'h14;
    localparam [15:0] R_ANN_TIMEOUT   = 16'h18;
    localparam [15:0] R_STEPS_LIMIT   = 16'h1C;
    localparam [15:0] R_TIME_SOURCE   = 16'h20;
    localparam [15:0] R_SIG_INTERVAL  = 16'h24;
    localparam [15:0] R_SIG_LOG       = 16'h28;
    localparam [15:0] R_ROLE_STATUS   = 16'h2C;
    localparam [15:0] R_GM_INFO       = 16'h30;
    localparam [15:0] R_GM_QUALITY    = 16'h34;
    localparam [15:0] R_GM_ID_LO      = 16'h38;
    localparam [15:0] R_GM_ID_HI      = 16'h3C;
    localparam [15:0] R_GM_STEPS      = 16'h40;
    localparam [15:0] R_GM_TIME       = 16'h44;
    localparam [15:0] R_NBR_STATUS    = 16'h48;
    localparam [15:0] R_SIG_TIMEOUT   = 16'h4C;
    localparam [15:0] R_RX_ANNOUNCE   = 16'h60;
    localparam [15:0] R_DISCARD_STEPS = 16'h64;
    localparam [15:0] R_DISCARD_OWN   = 16'h68;
    localparam [15:0] R_DISCARD_LOOP  = 16'h6C;
    localparam [15:0] R_ANN_TIMEOUTS  = 16'h70;
    localparam [15:0] R_TX_ANNOUNCE   = 16'h74;
    localparam [15:0] R_RX_SIGNALING  = 16'h78;
    localparam [15:0] R_TX_SIGNALING  = 16'h7C;

    logic                        clk = 1'b0;
    logic                        rst_n = 1'b0;
    logic [NP-1:0]               port_rst = '0;
    logic [NP*EW-1:0]            port_epoch = '0;
    logic [ND-1:0]               dom_rst = '0;
    logic [ND*EW-1:0]            dom_epoch = '0;
    logic                        reg_valid = 1'b0;
    logic                        reg_write = 1'b0;
    logic [15:0]                 reg_addr = '0;
    logic [31:0]                 reg_wdata = '0;
    logic [31:0]                 reg_rdata;
    logic                        reg_hit;
    logic [ND*8-1:0]             cfg_dom_number = {8'd20, 8'd0};
    logic [ND*4-1:0]             cfg_dom_major_sdo = {4'd1, 4'd1};
    logic [ND*8-1:0]             cfg_dom_minor_sdo = '0;
    logic [NP-1:0]               desc_valid;
    logic [NP-1:0]               desc_req;
    logic [NP-1:0]               desc_grant;
    logic [NP-1:0]               desc_word_valid;
    logic [NP*`ATW_DESC_WORD_W-1:0] desc_word_data;
    logic [NP-1:0]               desc_word_last;
    logic [NP-1:0]               desc_word_drop;
    logic [NP-1:0]               ann_valid;
    logic [NP*QW-1:0]            ann_data;
    logic [NP-1:0]               ann_ready = '0;
    logic [NP-1:0]               sig_valid;
    logic [NP*QW-1:0]            sig_data;
    logic [NP-1:0]               sig_ready = '0;
    logic                        body_valid;
    logic [2:0]                  body_port;
    logic [`ATW_BWR_W-1:0]       body_data;
    logic                        body_ready = '0;
    logic                        tr_valid;
    logic [2:0]                  tr_port;
    logic [`ATW_TRACE_SLOT_W-1:0] tr_slot;
    logic [1:0]                  tr_dom;
    logic                        tr_commit;
    logic [NP-1:0]               as_capable = '1;
    logic [ND-1:0]               sync_loss = '0;
    logic [ND-1:0]               servo_unusable = '0;
    logic [ND*NP*2-1:0]          role;
    logic [ND-1:0]               is_gm;
    logic [`ATW_IRQ_W-1:0]       irq_event;
    logic [NP-1:0]               one_step_rx_cfg = '0;
    logic [ND*NP-1:0]            nbr_one_step_rx;
    logic [ND-1:0]               sync_uncertain;

    atw_bmca #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND)
    ) dut (
        .clk              (clk),
        .rst_n            (rst_n),
        .port_rst         (port_rst),
        .port_epoch       (port_epoch),
        .dom_rst          (dom_rst),
        .dom_epoch        (dom_epoch),
        .reg_valid        (reg_valid),
        .reg_write        (reg_write),
        .reg_addr         (reg_addr),
        .reg_wdata        (reg_wdata),
        .reg_rdata        (reg_rdata),
        .reg_hit          (reg_hit),
        .cfg_clock_id     (OWN_ID),
        .cfg_dom_number   (cfg_dom_number),
        .cfg_dom_major_sdo(cfg_dom_major_sdo),
        .cfg_dom_minor_sdo(cfg_dom_minor_sdo),
        .desc_valid       (desc_valid),
        .desc_req         (desc_req),
        .desc_grant       (desc_grant),
        .desc_word_valid  (desc_word_valid),
        .desc_word_data   (desc_word_data),
        .desc_word_last   (desc_word_last),
        .desc_word_drop   (desc_word_drop),
        .ann_valid        (ann_valid),
        .ann_data         (ann_data),
        .ann_ready        (ann_ready),
        .sig_valid        (sig_valid),
        .sig_data         (sig_data),
        .sig_ready        (sig_ready),
        .body_valid       (body_valid),
        .body_port        (body_port),
        .body_data        (body_data),
        .body_ready       (body_ready),
        .tr_valid         (tr_valid),
        .tr_port          (tr_port),
        .tr_slot          (tr_slot),
        .tr_dom           (tr_dom),
        .tr_commit        (tr_commit),
        .as_capable       (as_capable),
        .sync_loss        (sync_loss),
        .servo_unusable   (servo_unusable),
        .one_step_rx_cfg  (one_step_rx_cfg),
        .nbr_one_step_rx  (nbr_one_step_rx),
        .sync_uncertain   (sync_uncertain),
        .role             (role),
        .is_gm            (is_gm),
        .irq_event        (irq_event)
    );

    always #6.25 clk = ~clk;

    // Descriptor store of every port, the other engines hold the read port a quarter of the time
    atw_desc_bfm #(
        .NP    (NP),
        .DESC_W(DW),
        .WORDS (`ATW_DA_WORDS)
    ) u_desc (
        .clk            (clk),
        .rst_n          (rst_n),
        .desc_valid     (desc_valid),
        .desc_req       (desc_req),
        .desc_grant     (desc_grant),
        .desc_word_valid(desc_word_valid),
        .desc_word_data (desc_word_data),
        .desc_word_last (desc_word_last),
        .desc_word_drop (desc_word_drop)
    );

    // Observed traffic
    typedef struct {
        int         port;
        int         slot;
        int         dom;
        bit         commit;
    } trace_cmd_t;

    trace_cmd_t     trace_cmds[$];
    logic [QW-1:0]  ann_seen [NP][$];
    logic [QW-1:0]  sig_seen [NP][$];

    // Bodies posted with the requests, from the body writer, with the request's pathTrace fields
    logic [`ATW_BODY_W-1:0] posted_body [NP][2];
    logic [`ATW_BODY_W-1:0] ann_body_seen [NP][$];
    logic [`ATW_BODY_W-1:0] sig_body_seen [NP][$];

    function automatic logic [`ATW_BODY_W-1:0] with_trace(input logic [QW-1:0] request,
                                                          input logic [`ATW_BODY_W-1:0] body);
        body[`ATW_B_TR_LEN] = request[`ATW_Q_TR_LEN];
        body[`ATW_B_TR_SLOT] = request[`ATW_Q_TR_SLOT];
        body[`ATW_B_TR_PORT] = request[`ATW_Q_TR_PORT];
        body[`ATW_B_TR_VALID] = request[`ATW_Q_TR_VALID];
        body[`ATW_B_TR_OVERFLOW] = request[`ATW_Q_TR_OVERFLOW];
        return body;
    endfunction
    int             role_irqs = 0;
    int             timeout_irqs = 0;
    int             cycle = 0;
    int             checks = 0;
    int             seed;

    always @(posedge clk) begin
        cycle++;
        if (rst_n) begin
            if (tr_valid) trace_cmds.push_back('{port: tr_port, slot: tr_slot, dom: tr_dom, commit: tr_commit});
            if (dut.u_tx.u_stage.load && !dut.u_tx.u_stage.busy) begin
                posted_body[dut.u_tx.u_stage.load_port][dut.u_tx.u_stage.load_line == `ATW_TXQ_SIGNALING] =
                    dut.u_tx.u_stage.load_body;
            end
            for (int p = 0; p < NP; p++) begin
                if (ann_valid[p] && ann_ready[p]) begin
                    ann_seen[p].push_back(ann_data[p*QW +: QW]);
                    ann_body_seen[p].push_back(with_trace(ann_data[p*QW +: QW], posted_body[p][0]));
                end
                if (sig_valid[p] && sig_ready[p]) begin
                    sig_seen[p].push_back(sig_data[p*QW +: QW]);
                    sig_body_seen[p].push_back(posted_body[p][1]);
                end
            end
            if (irq_event[`ATW_IRQ_ROLE]) role_irqs++;
            if (irq_event[`ATW_IRQ_ANN_TIMEOUT]) timeout_irqs++;
        end
    end

    // Random TX backpressure
    always @(negedge clk) begin
        ann_ready = NP'($urandom) | NP'($urandom);
        sig_ready = NP'($urandom);
        body_ready = 1'($urandom);
    end

    task automatic fail(input string reason);
        $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
        $fatal(1, "%s", reason);
    endtask

    task automatic expect_equal(input string what, input logic [63:0] seen, input logic [63:0] want);
        checks++;
        if (seen !== want) fail($sformatf("%s is %h, expected %h", what, seen, want));
    endtask

    // Register access, response one cycle after the request
    task automatic reg_write_word(input int dom, input logic [15:0] offset, input logic [31:0] value);
        @(negedge clk);
        reg_valid = 1'b1;
        reg_write = 1'b1;
        reg_addr = `ATW_WIN_BMCA + 16'(dom * 'h80) + offset;
        reg_wdata = value;
        @(negedge clk);
        reg_valid = 1'b0;
        reg_write = 1'b0;
        if (!reg_hit) fail($sformatf("write to %h not decoded", reg_addr));

        // Leave the seven cycles per access of atw_regs
        repeat (6) @(negedge clk);
    endtask

    task automatic reg_read_word(input int dom, input logic [15:0] offset, output logic [31:0] value);
        @(negedge clk);
        reg_valid = 1'b1;
        reg_write = 1'b0;
        reg_addr = `ATW_WIN_BMCA + 16'(dom * 'h80) + offset;
        @(negedge clk);
        reg_valid = 1'b0;
        if (!reg_hit) fail($sformatf("read of %h not decoded", reg_addr));

        // A counter answers in the third cycle after the read
        value = reg_rdata;
        repeat (2) begin
            @(negedge clk);
            value = value | reg_rdata;
        end
        repeat (4) @(negedge clk);
    endtask

    task automatic expect_reg(input string name, input int dom, input logic [15:0] offset, input logic [31:0] want);
        logic [31:0] value;
        reg_read_word(dom, offset, value);
        expect_equal($sformatf("%s of domain %0d", name, dom), 64'(value), 64'(want));
    endtask

    // Build an Announce descriptor
    function automatic logic [DW-1:0] announce(input int port, input int dom, input logic [63:0] source,
                                               input logic [15:0] steps, input bit trace_valid, input int slot,
                                               input int length, input bit own_in_trace, input bit overflow);
        logic [DW-1:0] desc = '0;
        logic [`ATW_BODY_W-1:0] body = '0;
        logic [79:0] source_port = {source, 16'd1};
        body[`ATW_B_UTC_OFFSET] = 16'd37;
        body[`ATW_B_PRIO1] = 8'd100;
        body[`ATW_B_QUALITY] = 32'h06_21_4E5D;
        body[`ATW_B_PRIO2] = 8'd101;
        body[`ATW_B_GM_ID] = GM_ID;
        body[`ATW_B_STEPS] = steps;
        body[`ATW_B_TIME_SOURCE] = 8'h20;
        body[`ATW_B_TR_SLOT] = slot[`ATW_TRACE_SLOT_W-1:0];
        body[`ATW_B_TR_LEN] = length[6:0];
        body[`ATW_B_TR_OVERFLOW] = overflow;
        body[`ATW_B_TR_OWN_ID] = own_in_trace;
        body[`ATW_B_TR_PORT] = port[2:0];
        body[`ATW_B_TR_VALID] = trace_valid;
        desc[`ATW_DA_TYPE] = `ATW_MSG_ANNOUNCE;
        desc[`ATW_DA_DOM] = dom[1:0];
        desc[`ATW_DA_FLAGS] = 8'h08;
        desc[`ATW_DA_SRC_ID] = source_port;
        desc[`ATW_DA_PORT_EPOCH] = port_epoch[port*EW +: EW];
        desc[`ATW_DA_DOM_EPOCH] = dom_epoch[dom*EW +: EW];
        desc[`ATW_DA_BODY] = body[`ATW_DA_BODY_W-1:0];
        return desc;
    endfunction

    function automatic logic [DW-1:0] signaling(input int port, input int dom, input logic [7:0] subtype = 8'h04,
                                                input logic [7:0] flags = 8'h00,
                                                input logic [63:0] source = NEIGHBOR_ID);
        logic [DW-1:0] desc = '0;
        logic [`ATW_BODY_W-1:0] body = '0;
        body[`ATW_B_TARGET_ID] = {80{1'b1}};
        body[`ATW_B_SIG_SUBTYPE] = subtype;
        body[`ATW_B_SIG_INT0] = 8'hFD;
        body[`ATW_B_SIG_FLAGS] = flags;
        desc[`ATW_DA_TYPE] = `ATW_MSG_SIGNALING;
        desc[`ATW_DA_DOM] = dom[1:0];
        desc[`ATW_DA_SRC_ID] = {source, 16'd1};
        desc[`ATW_DA_BODY] = body[`ATW_DA_BODY_W-1:0];
        desc[`ATW_DA_PORT_EPOCH] = port_epoch[port*EW +: EW];
        desc[`ATW_DA_DOM_EPOCH] = dom_epoch[dom*EW +: EW];
        return desc;
    endfunction

    // Hand a descriptor to the port's store and wait until it has been read and evaluated
    task automatic send_desc(input int port, input logic [DW-1:0] desc);
        automatic int granted_before;
        @(negedge clk);
        granted_before = u_desc.granted;
        u_desc.push(port, desc);
        while (u_desc.granted == granted_before) @(negedge clk);
        repeat (`ATW_DA_WORDS + 4) @(negedge clk);
    endtask

    task automatic expect_trace(input string what, input int port, input int slot, input int dom, input bit commit);
        if (trace_cmds.size() != 1) fail($sformatf("%s: %0d trace commands, expected 1", what, trace_cmds.size()));
        expect_equal({what, " trace port"}, 64'(trace_cmds[0].port), 64'(port));
        expect_equal({what, " trace slot"}, 64'(trace_cmds[0].slot), 64'(slot));
        expect_equal({what, " trace domain"}, 64'(trace_cmds[0].dom), 64'(dom));
        expect_equal({what, " trace commit"}, 64'(trace_cmds[0].commit), 64'(commit));
        void'(trace_cmds.pop_front());
    endtask

    task automatic expect_no_trace(input string what);
        if (trace_cmds.size() != 0) fail($sformatf("%s: unexpected trace command", what));
    endtask

    task automatic clear_seen();
        for (int p = 0; p < NP; p++) begin
            ann_seen[p].delete();
            sig_seen[p].delete();
            ann_body_seen[p].delete();
            sig_body_seen[p].delete();
        end
    endtask

    // Check every Announce of one domain on one port
    task automatic check_announces(input string what, input int port, input int dom, input int min_count,
                                   input int max_count, input bit as_gm, input logic [15:0] steps,
                                   input bit trace_valid, input int trace_port, input int trace_slot,
                                   input int trace_len);
        int count = 0;
        int last_seq = -1;
        foreach (ann_seen[port][i]) begin
            logic [QW-1:0] request = ann_seen[port][i];
            logic [`ATW_BODY_W-1:0] body = ann_body_seen[port][i];
            if (int'(request[`ATW_Q_DOM]) != dom) continue;
            count++;
            expect_equal({what, " type"}, 64'(request[`ATW_Q_TYPE]), 64'(`ATW_MSG_ANNOUNCE));
            expect_equal({what, " handle"}, 64'(request[`ATW_Q_HANDLE]),
                         64'({4'd0, 2'(dom), `ATW_MSG_ANNOUNCE, `ATW_ENG_BMCA}));
            expect_equal({what, " domainNumber"}, 64'(request[`ATW_Q_DOMAIN_NUM]), 64'(cfg_dom_number[dom*8 +: 8]));
            expect_equal({what, " log interval"}, 64'(request[`ATW_Q_LOG_INT]), 64'(dom == 0 ? 8'hFD : 8'h00));
            expect_equal({what, " port epoch"}, 64'(request[`ATW_Q_PORT_EPOCH]), 64'(port_epoch[port*EW +: EW]));
            if (last_seq >= 0) expect_equal({what, " sequenceId"}, 64'(request[`ATW_Q_SEQ]), 64'(16'(last_seq + 1)));
            last_seq = request[`ATW_Q_SEQ];
            expect_equal({what, " stepsRemoved"}, 64'(body[`ATW_B_STEPS]), 64'(steps));
            expect_equal({what, " TR_VALID"}, 64'(body[`ATW_B_TR_VALID]), 64'(trace_valid));
            expect_equal({what, " TR_OVERFLOW"}, 64'(body[`ATW_B_TR_OVERFLOW]), 64'(!trace_valid));
            if (trace_valid) begin
                expect_equal({what, " TR_LEN"}, 64'(body[`ATW_B_TR_LEN]), 64'(trace_len));
                if (trace_len != 0) begin
                    expect_equal({what, " TR_PORT"}, 64'(body[`ATW_B_TR_PORT]), 64'(trace_port));
                    expect_equal({what, " TR_SLOT"}, 64'(body[`ATW_B_TR_SLOT]), 64'(trace_slot));
                end
            end
            if (as_gm) begin
                expect_equal({what, " grandmasterIdentity"}, body[`ATW_B_GM_ID], OWN_ID);
                expect_equal({what, " priority1"}, 64'(body[`ATW_B_PRIO1]), 64'd7);
                expect_equal({what, " priority2"}, 64'(body[`ATW_B_PRIO2]), 64'd9);
                expect_equal({what, " quality"}, 64'(body[`ATW_B_QUALITY]), 64'h0621_4E5D);
                expect_equal({what, " flags"}, 64'(request[`ATW_Q_FLAGS]), 64'h0008);
            end else begin
                expect_equal({what, " grandmasterIdentity"}, body[`ATW_B_GM_ID], GM_ID);
                expect_equal({what, " priority1"}, 64'(body[`ATW_B_PRIO1]), 64'd100);
                expect_equal({what, " priority2"}, 64'(body[`ATW_B_PRIO2]), 64'd101);
                expect_equal({what, " timeSource"}, 64'(body[`ATW_B_TIME_SOURCE]), 64'h20);
                expect_equal({what, " flags"}, 64'(request[`ATW_Q_FLAGS]), 64'h0008);
            end
        end
        if (count < min_count || count > max_count)
            fail($sformatf("%s: %0d Announces on port %0d, expected %0d to %0d", what, count, port, min_count, max_count));
    endtask

    // Announce of a grandmaster that sends its own vector
    function automatic logic [DW-1:0] gm_announce(input int port, input int dom, input logic [7:0] priority1,
                                                  input logic [63:0] clock_id, input int slot);
        logic [DW-1:0] desc = announce(port, dom, clock_id, 16'd0, 1, slot, 1, 0, 0);
        logic [`ATW_BODY_W-1:0] body = `ATW_BODY_W'(desc[`ATW_DA_BODY]);
        body[`ATW_B_PRIO1] = priority1;
        body[`ATW_B_GM_ID] = clock_id;
        desc[`ATW_DA_BODY] = body[`ATW_DA_BODY_W-1:0];
        return desc;
    endfunction

    // Vector the model keeps for that Announce
    function automatic atw_bmca_vec_t gm_vector(input int port, input logic [7:0] priority1,
                                                input logic [63:0] clock_id);
        atw_bmca_vec_t v;
        v.prio1 = priority1;
        v.quality = 32'h06_21_4E5D;
        v.prio2 = 8'd101;
        v.gm_id = clock_id;
        v.steps = 16'd0;
        v.src_id = {clock_id, 16'd1};
        v.rx_port = 16'(port);
        return v;
    endfunction

    // Roles with one port demoted, which the slave search skips while another vector is stored
    function automatic atw_bmca_result_t demoted_roles(input atw_bmca_node_t node, input int demoted);
        atw_bmca_node_t others = node;
        atw_bmca_result_t expected;
        bit any_other = 1'b0;
        others.stored_valid[demoted] = 0;
        for (int p = 0; p < NP; p++) any_other |= others.enabled[p] && others.stored_valid[p];
        if (!any_other) return atw_bmca_auto(node);
        expected = atw_bmca_auto(others);
        if (node.enabled[demoted] && node.stored_valid[demoted] &&
            atw_bmca_key(node.stored[demoted]) < atw_bmca_key(atw_bmca_sent(node, expected, demoted)))
            expected.role[demoted] = ATW_BMCA_PASSIVE;
        return expected;
    endfunction

    // Wait up to two sweeps for the roles of domain 0 to match the model, then check the registers
    task automatic expect_model_roles(input string what, input atw_bmca_node_t node, input int demoted = -1);
        atw_bmca_result_t expected = (demoted < 0) ? atw_bmca_auto(node) : demoted_roles(node, demoted);
        logic [31:0] word = atw_bmca_role_word(expected, NP);
        int waited = 0;
        while (role[0 +: 2*NP] !== word[2*NP-1:0] && waited < 2 * ND * NP) begin
            @(negedge clk);
            waited++;
        end
        $display("tb_bmca: %s, roles %b after %0d cycles, model %b (%s)", what, role[0 +: 2*NP], waited,
                 word[2*NP-1:0], expected.is_gm ? "grandmaster" : $sformatf("slave port %0d", expected.slave_port));
        expect_reg({what, ": ROLE_STATUS"}, 0, R_ROLE_STATUS, word);
        expect_equal({what, ": is_gm"}, 64'(is_gm[0]), 64'(expected.is_gm));
    endtask

    logic [31:0] value;

    initial begin
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        void'($urandom(seed));
        $display("tb_bmca: seed %0d", seed);
        repeat (5) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;

        // Reset values
        $display("tb_bmca: reset values");
        expect_reg("PRIORITY", 0, R_PRIORITY, 32'h0000_F8F8);
        expect_reg("CLOCK_QUALITY", 1, R_QUALITY, 32'hF8FE_4100);
        expect_reg("STEPS_REMOVED_LIMIT", 0, R_STEPS_LIMIT, 32'd255);
        expect_reg("ANN_RECEIPT_TIMEOUT", 0, R_ANN_TIMEOUT, 32'd240_000_000);
        expect_reg("ROLE_STATUS", 0, R_ROLE_STATUS, 32'd0);
        expect_reg("GM_INFO", 0, R_GM_INFO, 32'd0);

        // Domain 0 relays from port 0, domain 1 is grandmaster on every port
        $display("tb_bmca: configure");
        reg_write_word(0, R_PORT_ROLE, 32'b01_01_01_10);
        reg_write_word(0, R_ANN_INTERVAL, 32'd400);
        reg_write_word(0, R_ANN_LOG, 32'h0000_00FD);
        reg_write_word(0, R_ANN_TIMEOUT, 32'd3000);
        reg_write_word(1, R_PORT_ROLE, 32'b01_01_01_01);
        reg_write_word(1, R_PRIORITY, 32'h0000_0907);
        reg_write_word(1, R_QUALITY, 32'h0621_4E5D);
        reg_write_word(1, R_ANN_INTERVAL, 32'd600);
        reg_write_word(1, R_SIG_INTERVAL, 32'd700);
        reg_write_word(1, R_SIG_LOG, 32'd3);
        reg_write_word(1, R_BMCA_CFG, 32'h3);
        repeat (4) @(negedge clk);
        expect_reg("ROLE_STATUS", 0, R_ROLE_STATUS, 32'b01_01_01_10);
        expect_equal("role output", 64'(role), 64'({8'b01_01_01_01, 8'b01_01_01_10}));
        expect_equal("is_gm", 64'(is_gm), 64'b10);
        if (role_irqs == 0) fail("no role interrupt");

        // A qualified Announce on the slave port is recorded and committed
        $display("tb_bmca: Announce receipt and qualification");
        trace_cmds.delete();
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 1, 2, 5, 0, 0));
        expect_trace("qualified", 0, 2, 0, 1);
        expect_reg("GM_INFO", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd0, 1'b1});
        expect_reg("GM_ID_LO", 0, R_GM_ID_LO, GM_ID[31:0]);
        expect_reg("GM_ID_HI", 0, R_GM_ID_HI, GM_ID[63:32]);
        expect_reg("GM_STEPS_REMOVED", 0, R_GM_STEPS, 32'd3);
        expect_reg("GM_QUALITY", 0, R_GM_QUALITY, 32'h0621_4E5D);
        expect_reg("GM_TIME_SOURCE", 0, R_GM_TIME, 32'h0820_0025);

        // Discards, each releases its slot
        send_desc(0, announce(0, 0, OWN_ID, 16'd3, 1, 3, 5, 0, 0));
        expect_trace("own", 0, 3, 0, 0);
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd255, 1, 4, 5, 0, 0));
        expect_trace("steps", 0, 4, 0, 0);
        reg_write_word(0, R_STEPS_LIMIT, 32'd10);
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd10, 1, 5, 5, 0, 0));
        expect_trace("steps at limit", 0, 5, 0, 0);
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 1, 6, 5, 1, 0));
        expect_trace("loop", 0, 6, 0, 0);

        // Qualified on a master port only releases
        send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd1, 1, 1, 2, 0, 0));
        expect_trace("master port", 1, 1, 0, 0);

        // Stale port epoch is dropped without a trace command
        begin
            automatic logic [DW-1:0] stale = announce(0, 0, NEIGHBOR_ID, 16'd1, 1, 7, 2, 0, 0);
            stale[`ATW_DA_PORT_EPOCH] = 4'd9;
            send_desc(0, stale);
            expect_no_trace("stale");
        end
        send_desc(2, signaling(2, 1));
        expect_no_trace("signaling");

        expect_reg("RX_ANNOUNCE", 0, R_RX_ANNOUNCE, 32'd6);
        expect_reg("DISCARD_OWN", 0, R_DISCARD_OWN, 32'd1);
        expect_reg("DISCARD_STEPS", 0, R_DISCARD_STEPS, 32'd2);
        expect_reg("DISCARD_LOOP", 0, R_DISCARD_LOOP, 32'd1);
        expect_reg("RX_SIGNALING", 1, R_RX_SIGNALING, 32'd1);
        expect_reg("GM_STEPS_REMOVED", 0, R_GM_STEPS, 32'd3);

        // Announce and Signaling transmit, the slave port keeps the trace alive
        $display("tb_bmca: Announce transmit");
        clear_seen();
        for (int k = 0; k < 4; k++) begin
            repeat (500) @(negedge clk);
            send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 1, 2, 5, 0, 0));
            expect_trace("refresh", 0, 2, 0, 1);
        end
        for (int p = 1; p < NP; p++) begin
            check_announces($sformatf("relay port %0d", p), p, 0, 4, 7, 0, 16'd4, 1, 0, 2, 5);
            check_announces($sformatf("gm port %0d", p), p, 1, 2, 5, 1, 16'd0, 1, 0, 0, 0);
        end
        check_announces("slave port", 0, 0, 0, 0, 0, 16'd4, 1, 0, 2, 5);
        check_announces("gm port 0", 0, 1, 2, 5, 1, 16'd0, 1, 0, 0, 0);
        for (int p = 0; p < NP; p++) begin
            if (sig_seen[p].size() < 4 || sig_seen[p].size() > 10)
                fail($sformatf("%0d Signaling messages on port %0d", sig_seen[p].size(), p));
            foreach (sig_seen[p][i]) begin
                automatic logic [QW-1:0] request = sig_seen[p][i];
                automatic logic [`ATW_BODY_W-1:0] body = sig_body_seen[p][i];
                expect_equal("Signaling type", 64'(request[`ATW_Q_TYPE]), 64'(`ATW_MSG_SIGNALING));
                expect_equal("Signaling domain", 64'(request[`ATW_Q_DOM]), 64'd1);
                expect_equal("Signaling target", 64'(body[`ATW_B_TARGET_ID]), 64'hFFFF_FFFF_FFFF_FFFF);
                expect_equal("Signaling log interval", 64'(request[`ATW_Q_LOG_INT]), 64'h7F);
                // Every interval sends the gPTP-capable TLV and then the interval request
                if (i > 0) begin
                    automatic logic [`ATW_BODY_W-1:0] previous = sig_body_seen[p][i-1];
                    if (body[`ATW_B_SIG_SUBTYPE] == previous[`ATW_B_SIG_SUBTYPE])
                        fail($sformatf("two Signaling messages of subtype %0d in a row on port %0d",
                                       body[`ATW_B_SIG_SUBTYPE], p));
                end
                if (body[`ATW_B_SIG_SUBTYPE] != 8'd2) begin
                    expect_equal("Signaling subtype", 64'(body[`ATW_B_SIG_SUBTYPE]), 64'd4);
                    expect_equal("Signaling interval", 64'(body[`ATW_B_SIG_INT0]), 64'd3);
                end else begin
                    expect_equal("interval request subtype", 64'(body[`ATW_B_SIG_SUBTYPE]), 64'd2);
                    expect_equal("interval request linkDelayInterval", 64'(body[`ATW_B_SIG_INT0]), 64'h80);
                    expect_equal("interval request timeSyncInterval", 64'(body[`ATW_B_SIG_INT1]), 64'h80);
                    expect_equal("interval request announceInterval", 64'(body[`ATW_B_SIG_INT2]), 64'h80);
                    expect_equal("interval request flags", 64'(body[`ATW_B_SIG_FLAGS]), 64'h03);
                end
                if (i > 0) expect_equal("Signaling sequenceId", 64'(request[`ATW_Q_SEQ]),
                                        64'(16'(sig_seen[p][i-1][`ATW_Q_SEQ] + 1)));
            end
        end
        expect_reg("ANN_TIMEOUT", 0, R_ANN_TIMEOUTS, 32'd0);

        // Receipt timeout ages the information and releases the trace
        $display("tb_bmca: receipt timeout");
        trace_cmds.delete();
        repeat (3200) @(negedge clk);
        expect_reg("ANN_TIMEOUT", 0, R_ANN_TIMEOUTS, 32'd1);
        if (timeout_irqs != 1) fail($sformatf("%0d timeout interrupts", timeout_irqs));
        expect_reg("GM_INFO valid", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd0, 1'b0});
        expect_trace("timeout", 0, 2, 0, 0);
        clear_seen();
        repeat (1000) @(negedge clk);
        for (int p = 0; p < NP; p++) check_announces("aged relay", p, 0, 0, 0, 0, 16'd4, 1, 0, 2, 5);
        expect_reg("ANN_TIMEOUT once", 0, R_ANN_TIMEOUTS, 32'd1);

        // An empty trace is relayed as own identity, a lost one not at all
        $display("tb_bmca: trace flags");
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 0, 0, 0, 0, 0));
        expect_no_trace("empty trace");
        clear_seen();
        repeat (900) @(negedge clk);
        check_announces("empty trace relay", 1, 0, 1, 4, 0, 16'd4, 1, 0, 0, 0);
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 0, 0, 3, 0, 0));
        clear_seen();
        repeat (900) @(negedge clk);
        check_announces("lost trace relay", 2, 0, 1, 4, 0, 16'd4, 0, 0, 0, 0);
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 1, 1, 64, 0, 1));
        expect_trace("overflow", 0, 1, 0, 1);
        clear_seen();
        repeat (900) @(negedge clk);
        check_announces("overflow relay", 3, 0, 1, 4, 0, 16'd4, 0, 0, 0, 0);

        // asCapable loss disables the port for every domain
        $display("tb_bmca: asCapable and port reset");
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd3, 1, 3, 2, 0, 0));
        trace_cmds.delete();
        role_irqs = 0;
        @(negedge clk);
        as_capable[2] = 1'b0;
        repeat (3) @(negedge clk);
        expect_reg("ROLE_STATUS", 0, R_ROLE_STATUS, 32'b01_00_01_10);
        expect_reg("ROLE_STATUS", 1, R_ROLE_STATUS, 32'b01_00_01_01);
        if (role_irqs != 1) fail($sformatf("%0d role interrupts for one change", role_irqs));
        clear_seen();
        repeat (1300) @(negedge clk);
        check_announces("not asCapable", 2, 0, 0, 0, 0, 16'd4, 1, 0, 3, 2);
        check_announces("not asCapable", 2, 1, 0, 0, 1, 16'd0, 1, 0, 0, 0);
        check_announces("asCapable", 1, 0, 2, 5, 0, 16'd4, 1, 0, 3, 2);
        as_capable[2] = 1'b1;

        // Port reset of the slave port drops the information silently
        @(negedge clk);
        port_rst[0] = 1'b1;
        port_epoch[0 +: EW] = port_epoch[0 +: EW] + 1'b1;
        repeat (3) @(negedge clk);
        port_rst[0] = 1'b0;
        repeat (3) @(negedge clk);
        expect_reg("GM_INFO after port reset", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd0, 1'b0});
        repeat (100) @(negedge clk);
        expect_no_trace("port reset");

        // Loss of Sync ages the domain
        $display("tb_bmca: loss of Sync and counters");
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd2, 1, 4, 2, 0, 0));
        expect_trace("after reset", 0, 4, 0, 1);
        @(negedge clk);
        sync_loss[0] = 1'b1;
        repeat (40) @(negedge clk);
        expect_reg("GM_INFO after loss of Sync", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd1, 3'd0, 1'b0});
        expect_trace("loss of Sync", 0, 4, 0, 0);
        sync_loss[0] = 1'b0;

        // A slave port that is reconfigured ages its information
        send_desc(0, announce(0, 0, NEIGHBOR_ID, 16'd2, 1, 5, 2, 0, 0));
        expect_trace("before reconfiguration", 0, 5, 0, 1);
        reg_write_word(0, R_PORT_ROLE, 32'b01_01_01_11);
        repeat (40) @(negedge clk);
        expect_reg("GM_INFO after reconfiguration", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd0, 1'b0});
        expect_trace("reconfiguration", 0, 5, 0, 0);
        reg_write_word(0, R_PORT_ROLE, 32'b01_01_01_10);

        // Counters clear on write
        reg_write_word(0, R_RX_ANNOUNCE, 32'd0);
        expect_reg("RX_ANNOUNCE cleared", 0, R_RX_ANNOUNCE, 32'd0);
        reg_read_word(1, R_TX_ANNOUNCE, value);
        if (value == 0) fail("TX_ANNOUNCE did not count");
        reg_read_word(1, R_TX_SIGNALING, value);
        if (value == 0) fail("TX_SIGNALING did not count");

        // Domain reset clears GM and stops transmit
        dom_rst[1] = 1'b1;
        repeat (3) @(negedge clk);
        expect_equal("is_gm in domain reset", 64'(is_gm), 64'b00);
        clear_seen();
        repeat (1300) @(negedge clk);
        for (int p = 0; p < NP; p++) check_announces("domain reset", p, 1, 0, 0, 1, 16'd0, 1, 0, 0, 0);
        dom_rst[1] = 1'b0;

        // Roles from the data-set comparison
        $display("tb_bmca: data-set comparison");
        reg_write_word(0, R_STEPS_LIMIT, 32'd255);
        reg_write_word(0, R_PORT_ROLE, 32'b01_01_01_01);
        reg_write_word(0, R_BMCA_CFG, 32'h4);
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS alone", 0, R_ROLE_STATUS, 32'b01_01_01_01);
        expect_equal("is_gm alone", 64'(is_gm[0]), 64'd1);

        // A better grandmaster on port 1 makes it the slave port
        trace_cmds.delete();
        send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd2, 1, 1, 2, 0, 0));
        expect_trace("ranked on a master port", 1, 1, 0, 0);
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS one neighbor", 0, R_ROLE_STATUS, 32'b01_01_10_01);
        expect_equal("is_gm with a better neighbor", 64'(is_gm[0]), 64'd0);
        send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd2, 1, 2, 2, 0, 0));
        expect_trace("recorded on the chosen slave port", 1, 2, 0, 1);
        expect_reg("GM_INFO chosen", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd1, 1'b1});

        // A shorter path on port 2 wins, port 1 then hears a better master and is passive
        send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd1, 1, 3, 2, 0, 0));
        send_desc(2, announce(2, 0, LOW_ID, 16'd1, 1, 1, 2, 0, 0));
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS two neighbors", 0, R_ROLE_STATUS, 32'b01_10_11_01);
        expect_reg("GM_INFO aged on the old slave port", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd1, 1'b0});

        // Better own priority makes this instance grandmaster again
        reg_write_word(0, R_PRIORITY, 32'h0000_0907);
        reg_write_word(0, R_QUALITY, 32'h0621_4E5D);
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS as grandmaster", 0, R_ROLE_STATUS, 32'b01_01_01_01);
        expect_equal("is_gm when better", 64'(is_gm[0]), 64'd1);
        clear_seen();
        repeat (900) @(negedge clk);
        for (int p = 0; p < NP; p++) check_announces("chosen grandmaster", p, 0, 1, 4, 1, 16'd0, 1, 0, 0, 0);

        // Vectors age out with the receipt timeout
        reg_write_word(0, R_PRIORITY, 32'h0000_F8F8);
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS back to port 2", 0, R_ROLE_STATUS, 32'b01_10_11_01);
        reg_write_word(0, R_ANN_TIMEOUTS, 32'd0);
        repeat (3200) @(negedge clk);
        expect_reg("ROLE_STATUS after timeout", 0, R_ROLE_STATUS, 32'b01_01_01_01);
        expect_reg("ANN_TIMEOUT of both ports", 0, R_ANN_TIMEOUTS, 32'd2);
        expect_equal("is_gm after timeout", 64'(is_gm[0]), 64'd1);

        // A domain whose timing signal fails leaves its slave port for another qualified one
        $display("tb_bmca: PTSF demotion");
        reg_write_word(0, R_ANN_TIMEOUT, 32'd1_000_000);
        send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd1, 1, 1, 2, 0, 0));
        send_desc(2, announce(2, 0, LOW_ID, 16'd1, 1, 1, 2, 0, 0));
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS before PTSF", 0, R_ROLE_STATUS, 32'b01_10_11_01);
        @(negedge clk);
        sync_loss[0] = 1'b1;
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS on PTSF-lossSync", 0, R_ROLE_STATUS, 32'b01_11_10_01);
        expect_reg("NBR_STATUS on PTSF-lossSync", 0, R_NBR_STATUS, 32'h0004_0000);
        sync_loss[0] = 1'b0;
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS after PTSF-lossSync", 0, R_ROLE_STATUS, 32'b01_11_10_01);
        servo_unusable[0] = 1'b1;
        repeat (5) @(negedge clk);
        servo_unusable[0] = 1'b0;
        repeat (100) @(negedge clk);
        expect_reg("ROLE_STATUS after PTSF-unusable on both", 0, R_ROLE_STATUS, 32'b01_10_11_01);
        expect_reg("NBR_STATUS after PTSF-unusable", 0, R_NBR_STATUS, 32'h0002_0000);

        // synchronizationUncertain is recorded, relayed and ranked below a certain source
        $display("tb_bmca: synchronizationUncertain");
        begin
            automatic logic [DW-1:0] uncertain = announce(2, 0, LOW_ID, 16'd1, 1, 2, 2, 0, 0);
            uncertain[`ATW_DA_FLAGS] = 8'h48;
            send_desc(2, uncertain);
            expect_reg("GM_INFO uncertain", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd1, 2'd0, 3'd2, 1'b1});
            expect_equal("sync_uncertain", 64'(sync_uncertain), 64'b01);
            clear_seen();
            repeat (900) @(negedge clk);
            if (ann_seen[0].size() == 0) fail("no Announce relayed while uncertain");
            foreach (ann_seen[0][i]) begin
                if (int'(ann_seen[0][i][`ATW_Q_DOM]) == 0)
                    expect_equal("relayed flags", 64'(ann_seen[0][i][`ATW_Q_FLAGS]), 64'h0048);
            end
            @(negedge clk);
            port_rst[1] = 1'b1;
            port_epoch[1*EW +: EW] = port_epoch[1*EW +: EW] + 1'b1;
            repeat (3) @(negedge clk);
            port_rst[1] = 1'b0;
            send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd1, 1, 3, 2, 0, 0));
            repeat (100) @(negedge clk);
            expect_reg("ROLE_STATUS with an uncertain neighbour", 0, R_ROLE_STATUS, 32'b01_11_10_01);
            send_desc(1, announce(1, 0, NEIGHBOR_ID, 16'd1, 1, 4, 2, 0, 0));
            expect_reg("GM_INFO certain", 0, R_GM_INFO, {8'd0, 8'd101, 8'd100, 2'd0, 2'd0, 3'd1, 1'b1});
            expect_equal("sync_uncertain cleared", 64'(sync_uncertain), 64'b00);
        end

        // A better grandmaster on a second port takes the slave role while the first is still heard
        $display("tb_bmca: better grandmaster on a second port");
        begin
            localparam [63:0] FIRST_ID = 64'h001B_19FF_FE00_00A0;
            localparam [63:0] SECOND_ID = 64'h001B_19FF_FE00_00C0;
            automatic atw_bmca_node_t node = atw_bmca_node_default(OWN_ID, NP);
            for (int p = 0; p < NP; p++) node.enabled[p] = 1;

            // Start from an empty domain
            @(negedge clk);
            dom_rst[0] = 1'b1;
            dom_epoch[0 +: EW] = dom_epoch[0 +: EW] + 1'b1;
            repeat (3) @(negedge clk);
            dom_rst[0] = 1'b0;
            reg_write_word(0, R_PRIORITY, 32'h0000_F8F8);
            reg_write_word(0, R_QUALITY, 32'hF8FE_4100);
            reg_write_word(0, R_ANN_TIMEOUT, 32'd1_000_000);
            expect_model_roles("no grandmaster heard", node);

            // Settle on the first grandmaster
            send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
            node.stored_valid[0] = 1;
            node.stored[0] = gm_vector(0, 8'd100, FIRST_ID);
            expect_model_roles("first grandmaster", node);
            send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
            expect_reg("GM_ID_LO of the first grandmaster", 0, R_GM_ID_LO, FIRST_ID[31:0]);

            // Both keep sending, the second one has priority1 50
            node.stored_valid[1] = 1;
            node.stored[1] = gm_vector(1, 8'd50, SECOND_ID);
            for (int k = 0; k < 4; k++) begin
                send_desc(1, gm_announce(1, 0, 8'd50, SECOND_ID, 2));
                expect_model_roles($sformatf("second grandmaster, Announce %0d", k), node);
                send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
                expect_model_roles($sformatf("first grandmaster again, Announce %0d", k), node);
            end
            expect_reg("GM_ID_LO of the second grandmaster", 0, R_GM_ID_LO, SECOND_ID[31:0]);

            // Announces of both in the same cycle
            for (int k = 0; k < 4; k++) begin
                automatic int granted_before;
                @(negedge clk);
                granted_before = u_desc.granted;
                u_desc.push(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
                u_desc.push(1, gm_announce(1, 0, 8'd50, SECOND_ID, 2));
                while (u_desc.granted < granted_before + 2) @(negedge clk);
                repeat (`ATW_DA_WORDS + 4) @(negedge clk);
                expect_model_roles($sformatf("both at once, round %0d", k), node);
            end

            // The servo meets the new grandmaster's time, which does not demote the new slave port
            @(negedge clk);
            servo_unusable[0] = 1'b1;
            repeat (5) @(negedge clk);
            servo_unusable[0] = 1'b0;
            repeat (2 * ND * NP) @(negedge clk);
            expect_model_roles("PTSF-unusable after the grandmaster change", node);
            expect_reg("NBR_STATUS after the grandmaster change", 0, R_NBR_STATUS, 32'h0000_0000);

            // A second PTSF-unusable from the same grandmaster demotes its port
            send_desc(1, gm_announce(1, 0, 8'd50, SECOND_ID, 2));
            @(negedge clk);
            servo_unusable[0] = 1'b1;
            repeat (5) @(negedge clk);
            servo_unusable[0] = 1'b0;
            repeat (2 * ND * NP + NP) @(negedge clk);
            expect_reg("ROLE_STATUS on a second PTSF-unusable", 0, R_ROLE_STATUS, 32'b01_01_11_10);
            expect_reg("NBR_STATUS on a second PTSF-unusable", 0, R_NBR_STATUS, 32'h0002_0000);

            // PTSF-lossSync is never excused, even right after a grandmaster change
            @(negedge clk);
            sync_loss[0] = 1'b1;
            repeat (2 * ND * NP + NP) @(negedge clk);
            expect_reg("ROLE_STATUS on PTSF-lossSync after the change", 0, R_ROLE_STATUS, 32'b01_01_10_01);
            expect_reg("NBR_STATUS on PTSF-lossSync after the change", 0, R_NBR_STATUS, 32'h0003_0000);
            sync_loss[0] = 1'b0;
            repeat (4) @(negedge clk);
            expect_reg("NBR_STATUS after PTSF-lossSync", 0, R_NBR_STATUS, 32'h0001_0000);

            // Both vectors time out
            reg_write_word(0, R_ANN_TIMEOUT, 32'd3000);
            repeat (3200) @(negedge clk);
            node.stored_valid[0] = 0;
            node.stored_valid[1] = 0;
            expect_model_roles("both timed out", node);

            // Let the excuse lapse, then the first PTSF-unusable must demote the new slave port
            $display("tb_bmca: PTSF-unusable after the excuse has lapsed");
            reg_write_word(0, R_ANN_TIMEOUT, 32'd2000);
            send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
            node.stored_valid[0] = 1;
            expect_model_roles("first grandmaster, excuse armed", node);
            send_desc(1, gm_announce(1, 0, 8'd50, SECOND_ID, 2));
            node.stored_valid[1] = 1;
            expect_model_roles("second grandmaster, excuse armed again", node);
            for (int k = 0; k < 6; k++) begin
                send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
                send_desc(1, gm_announce(1, 0, 8'd50, SECOND_ID, 2));
                repeat (500) @(negedge clk);
            end
            expect_model_roles("second grandmaster after the excuse", node);
            expect_reg("NBR_STATUS before the late PTSF-unusable", 0, R_NBR_STATUS, 32'h0000_0000);
            @(negedge clk);
            servo_unusable[0] = 1'b1;
            repeat (5) @(negedge clk);
            servo_unusable[0] = 1'b0;
            repeat (2 * ND * NP + NP) @(negedge clk);
            expect_reg("ROLE_STATUS on PTSF-unusable after the excuse", 0, R_ROLE_STATUS, 32'b01_01_11_10);
            expect_reg("NBR_STATUS on PTSF-unusable after the excuse", 0, R_NBR_STATUS, 32'h0002_0000);

            // Raise the flag again inside the excuse of the move back to the first grandmaster
            repeat (200) @(negedge clk);
            servo_unusable[0] = 1'b1;
            repeat (5) @(negedge clk);
            servo_unusable[0] = 1'b0;
            repeat (2 * ND * NP + NP) @(negedge clk);
            expect_reg("ROLE_STATUS on PTSF-unusable inside the excuse", 0, R_ROLE_STATUS, 32'b01_01_11_10);
            expect_reg("NBR_STATUS on PTSF-unusable inside the excuse", 0, R_NBR_STATUS, 32'h0002_0000);

            // Both vectors time out again
            repeat (2200) @(negedge clk);
            node.stored_valid[0] = 0;
            node.stored_valid[1] = 0;
            expect_model_roles("both timed out after the excuse checks", node);
        end

        // A better grandmaster on the last port wins the sweep against the running best of the others
        $display("tb_bmca: better grandmaster on the last port");
        begin
            localparam int LAST = NP - 1;
            localparam [63:0] FIRST_ID = 64'h001B_19FF_FE00_00A0;
            localparam [63:0] LAST_ID = 64'h001B_19FF_FE00_00E0;
            automatic atw_bmca_node_t node = atw_bmca_node_default(OWN_ID, NP);
            for (int p = 0; p < NP; p++) node.enabled[p] = 1;

            // Start from an empty domain
            @(negedge clk);
            dom_rst[0] = 1'b1;
            dom_epoch[0 +: EW] = dom_epoch[0 +: EW] + 1'b1;
            repeat (3) @(negedge clk);
            dom_rst[0] = 1'b0;
            reg_write_word(0, R_ANN_TIMEOUT, 32'd1_000_000);
            expect_model_roles("last port, no grandmaster heard", node);

            // Settle on the first grandmaster on port 0
            send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
            node.stored_valid[0] = 1;
            node.stored[0] = gm_vector(0, 8'd100, FIRST_ID);
            expect_model_roles("last port, first grandmaster", node);
            send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
            expect_reg("GM_ID_LO before the last port", 0, R_GM_ID_LO, FIRST_ID[31:0]);

            // The grandmaster on the last port has priority1 50, the first keeps sending
            node.stored_valid[LAST] = 1;
            node.stored[LAST] = gm_vector(LAST, 8'd50, LAST_ID);
            for (int k = 0; k < 3; k++) begin
                send_desc(LAST, gm_announce(LAST, 0, 8'd50, LAST_ID, 3));
                expect_model_roles($sformatf("last port grandmaster, Announce %0d", k), node);
                send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
                expect_model_roles($sformatf("first grandmaster heard again, Announce %0d", k), node);
            end
            expect_reg("GM_ID_LO of the last port grandmaster", 0, R_GM_ID_LO, LAST_ID[31:0]);
            expect_reg("GM_ID_HI of the last port grandmaster", 0, R_GM_ID_HI, LAST_ID[63:32]);

            // The first PTSF-unusable after the change is excused
            @(negedge clk);
            servo_unusable[0] = 1'b1;
            repeat (5) @(negedge clk);
            servo_unusable[0] = 1'b0;
            repeat (2 * ND * NP + NP) @(negedge clk);
            expect_model_roles("PTSF-unusable after the change to the last port", node);
            expect_reg("NBR_STATUS after the change to the last port", 0, R_NBR_STATUS, 32'h0000_0000);

            // Later sweeps keep the same grandmaster, so a second PTSF-unusable demotes the last port
            for (int k = 0; k < 2; k++) begin
                send_desc(0, gm_announce(0, 0, 8'd100, FIRST_ID, 1));
                send_desc(LAST, gm_announce(LAST, 0, 8'd50, LAST_ID, 3));
                repeat (200) @(negedge clk);
            end
            expect_model_roles("last port grandmaster before the second PTSF-unusable", node);
            @(negedge clk);
            servo_unusable[0] = 1'b1;
            repeat (5) @(negedge clk);
            servo_unusable[0] = 1'b0;
            repeat (2 * ND * NP + NP) @(negedge clk);
            expect_model_roles("second PTSF-unusable on the last port", node, LAST);
            expect_reg("NBR_STATUS on the second PTSF-unusable", 0, R_NBR_STATUS, 32'(1) << (16 + LAST));

            // Both vectors time out
            reg_write_word(0, R_ANN_TIMEOUT, 32'd2000);
            repeat (2200) @(negedge clk);
            node.stored_valid[0] = 0;
            node.stored_valid[LAST] = 0;
            expect_model_roles("last port and first timed out", node);
            expect_reg("NBR_STATUS after the timeout", 0, R_NBR_STATUS, 32'h0000_0000);
        end

        // External configuration keeps one slave port per domain
        $display("tb_bmca: external port configuration");
        reg_write_word(0, R_BMCA_CFG, 32'h0);
        reg_write_word(0, R_PORT_ROLE, 32'b01_01_10_10);
        repeat (4) @(negedge clk);
        expect_reg("ROLE_STATUS two slaves configured", 0, R_ROLE_STATUS, 32'b01_01_11_10);

        // Neighbour capabilities from Signaling
        $display("tb_bmca: Signaling receipt");
        send_desc(2, signaling(2, 1));
        send_desc(2, signaling(2, 1, 8'h02, 8'h07));
        expect_reg("NBR_STATUS capable", 1, R_NBR_STATUS, 32'h0000_0404);
        expect_equal("nbr_one_step_rx", 64'(nbr_one_step_rx), 64'(1 << (NP + 2)));
        send_desc(2, signaling(2, 1, 8'h02, 8'h03, OWN_ID));
        expect_equal("nbr_one_step_rx after own Signaling", 64'(nbr_one_step_rx), 64'(1 << (NP + 2)));
        send_desc(2, signaling(2, 1, 8'h02, 8'h03));
        expect_equal("nbr_one_step_rx cleared by flag", 64'(nbr_one_step_rx), 64'd0);
        send_desc(2, signaling(2, 1, 8'h02, 8'h07));
        reg_write_word(1, R_SIG_TIMEOUT, 32'd2000);
        repeat (1500) @(negedge clk);
        expect_reg("NBR_STATUS before timeout", 1, R_NBR_STATUS, 32'h0000_0404);
        repeat (600) @(negedge clk);
        expect_reg("NBR_STATUS after timeout", 1, R_NBR_STATUS, 32'd0);
        expect_equal("nbr_one_step_rx after timeout", 64'(nbr_one_step_rx), 64'd0);
        send_desc(3, signaling(3, 1));
        send_desc(3, signaling(3, 1, 8'h02, 8'h04));
        expect_reg("NBR_STATUS port 3", 1, R_NBR_STATUS, 32'h0000_0808);
        @(negedge clk);
        port_rst[3] = 1'b1;
        port_epoch[3*EW +: EW] = port_epoch[3*EW +: EW] + 1'b1;
        repeat (3) @(negedge clk);
        port_rst[3] = 1'b0;
        expect_reg("NBR_STATUS after port reset", 1, R_NBR_STATUS, 32'd0);

        // A required gPTP-capable neighbour gates the roles
        reg_write_word(1, R_SIG_TIMEOUT, 32'd1_000_000);
        reg_write_word(1, R_BMCA_CFG, 32'hB);
        repeat (4) @(negedge clk);
        expect_reg("ROLE_STATUS without capable neighbours", 1, R_ROLE_STATUS, 32'd0);
        send_desc(3, signaling(3, 1));
        repeat (4) @(negedge clk);
        expect_reg("ROLE_STATUS with one capable neighbour", 1, R_ROLE_STATUS, 32'b01_00_00_00);

        // A new one-step receive setting is announced at once
        $display("tb_bmca: one-step receive setting");
        clear_seen();
        @(negedge clk);
        one_step_rx_cfg[0] = 1'b1;
        repeat (40) @(negedge clk);
        begin
            automatic bit found = 1'b0;
            foreach (sig_seen[0][i]) begin
                automatic logic [`ATW_BODY_W-1:0] body = sig_body_seen[0][i];
                if (body[`ATW_B_SIG_SUBTYPE] == 8'd2) begin
                    expect_equal("one-step interval request flags", 64'(body[`ATW_B_SIG_FLAGS]), 64'h07);
                    found = 1'b1;
                end
            end
            if (!found) fail("no interval request after the one-step setting changed");
            foreach (sig_seen[1][i]) begin
                automatic logic [`ATW_BODY_W-1:0] body = sig_body_seen[1][i];
                if (body[`ATW_B_SIG_SUBTYPE] == 8'd2) fail("interval request on a port whose setting kept");
            end
        end

        $display("tb_bmca: %0d checks", checks);
        $display("TEST PASSED");
        $finish;
    end

    initial begin
        #(WATCHDOG * 12.5);
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
    end

endmodule
