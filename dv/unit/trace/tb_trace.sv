// PathTrace store unit testbench

`timescale 1ns / 1ps
`include "atw_defs.vh"

module tb_trace #(
    parameter NP = 8
);

    localparam ND = `ATW_MAX_DOMAINS;
    localparam PW = `ATW_PORT_W;
    localparam SW = `ATW_TRACE_SLOT_W;
    // One slot per holder: parser, four queued descriptors, two in the BMCA, a commit per
    // domain, and a posted request and a build per port
    localparam SLOTS = 1 + 4 + 2 + ND + 2 * NP;
    localparam ENTRIES = 64;
    localparam WATCHDOG = 2_000_000;

    logic                 clk = 1'b0;
    logic                 rst_n = 1'b0;
    logic [NP-1:0]        port_rst = '0;
    logic [NP-1:0]        alloc_req = '0;
    logic [NP-1:0]        alloc_grant;
    logic [NP*SW-1:0]      alloc_slot;
    logic [NP-1:0]        wr_valid = '0;
    logic [NP*SW-1:0]      wr_slot = '0;
    logic [NP*6-1:0]      wr_index = '0;
    logic [NP*64-1:0]     wr_data = '0;
    logic [NP-1:0]        done_valid = '0;
    logic [NP*SW-1:0]      done_slot = '0;
    logic [NP-1:0]        done_keep = '0;
    logic [NP-1:0]        rd_valid = '0;
    logic [NP-1:0]        rd_ready;
    logic [NP*PW-1:0]     rd_port = '0;
    logic [NP*SW-1:0]      rd_slot = '0;
    logic [NP*6-1:0]      rd_index = '0;
    logic [NP-1:0]        rsp_valid;
    logic [NP*64-1:0]     rsp_data;
    logic [NP-1:0]        hold_valid = '0;
    logic [NP*PW-1:0]     hold_port = '0;
    logic [NP*SW-1:0]      hold_slot = '0;
    logic [NP-1:0]        hold_set = '0;
    logic [NP-1:0]        post_valid = '0;
    logic [NP*PW-1:0]     post_port = '0;
    logic [NP*SW-1:0]     post_slot = '0;
    logic                 bm_valid = 1'b0;
    logic [PW-1:0]        bm_port = '0;
    logic [SW-1:0]        bm_slot = '0;
    logic [1:0]           bm_dom = '0;
    logic                 bm_commit = 1'b0;

    atw_trace #(
        .NUM_PORTS  (NP),
        .NUM_DOMAINS(ND)
    ) dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .port_rst   (port_rst),
        .alloc_req  (alloc_req),
        .alloc_grant(alloc_grant),
        .alloc_slot (alloc_slot),
        .wr_valid   (wr_valid),
        .wr_slot    (wr_slot),
        .wr_index   (wr_index),
        .wr_data    (wr_data),
        .done_valid (done_valid),
        .done_slot  (done_slot),
        .done_keep  (done_keep),
        .rd_valid   (rd_valid),
        .rd_ready   (rd_ready),
        .rd_port    (rd_port),
        .rd_slot    (rd_slot),
        .rd_index   (rd_index),
        .rsp_valid  (rsp_valid),
        .rsp_data   (rsp_data),
        .hold_valid (hold_valid),
        .hold_port  (hold_port),
        .hold_slot  (hold_slot),
        .hold_set   (hold_set),
        .post_valid (post_valid),
        .post_port  (post_port),
        .post_slot  (post_slot),
        .bm_valid   (bm_valid),
        .bm_port    (bm_port),
        .bm_slot    (bm_slot),
        .bm_dom     (bm_dom),
        .bm_commit  (bm_commit)
    );

    always #6.25 clk = ~clk;

    // Reference model of the slot rules
    bit          m_parse [NP][SLOTS];
    bit          m_desc [NP][SLOTS];
    bit          m_commit_valid [ND];
    int          m_commit_port [ND];
    int          m_commit_slot [ND];
    bit          m_hold_valid [NP];
    int          m_hold_port [NP];
    int          m_hold_slot [NP];
    int          m_alloc_ptr [NP];
    bit          m_exp_grant [NP];
    int          m_exp_slot [NP];
    bit          m_ans_grant [NP];
    int          m_ans_slot [NP];
    bit          m_rst [NP];
    bit          m_offer_valid [NP];
    bit          m_offer_new [NP];
    int          m_offer_reader [NP];
    bit          m_owner_valid [NP];
    int          m_owner [NP];
    int          m_rr_ptr [NP];
    bit          m_write_pending [NP];
    bit          m_pipe1 [NP];
    bit          m_pipe2 [NP];
    logic [63:0] m_pipe1_data [NP];
    logic [63:0] m_pipe2_data [NP];
    logic [63:0] shadow [NP][SLOTS][ENTRIES];
    int          shadow_len [NP][SLOTS];
    int          port_epoch [NP];
    bit          handshake [NP];
    bit          grant_seen [NP];
    int          grant_slot [NP];

    // Run statistics
    int cycle = 0;
    int grants = 0;
    int refusals = 0;
    int commits = 0;
    int drops = 0;
    int reads_checked = 0;
    int resets = 0;
    int waits_for_owner = 0;
    int posts = 0;
    int post_drops = 0;
    int posted_uncommitted = 0;
    int stale_commands = 0;
    int errors = 0;

    task automatic fail(input string reason);
        errors++;
        $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
        $fatal(1, "%s", reason);
    endtask

    function automatic bit slot_committed(int q, int s);
        for (int d = 0; d < ND; d++) begin
            if (m_commit_valid[d] && m_commit_port[d] == q && m_commit_slot[d] == s) return 1;
        end
        return 0;
    endfunction

    function automatic bit slot_held(int q, int s);
        for (int b = 0; b < NP; b++) begin
            if (m_hold_valid[b] && m_hold_port[b] == q && m_hold_slot[b] == s) return 1;
            if (hold_valid[b] && hold_set[b] && int'(hold_port[b*PW +: PW]) == q &&
                int'(hold_slot[b*SW +: SW]) == s) return 1;
            if (post_valid[b] && int'(post_port[b*PW +: PW]) == q && int'(post_slot[b*SW +: SW]) == s) return 1;
        end
        return 0;
    endfunction

    function automatic bit slot_free(int q, int s);
        return !m_parse[q][s] && !m_desc[q][s] && !slot_committed(q, s) && !slot_held(q, s);
    endfunction

    // Compare the outputs and advance the model at every edge
    always @(posedge clk) begin
        bit          exp_ready [NP];
        int          reader [NP];
        bit          accept [NP];
        logic [63:0] accept_data [NP];
        bit          take [NP];
        bit          bm_desc_before;

        cycle++;
        if (rst_n) begin
            // The store answers a request in the cycle after it
            for (int p = 0; p < NP; p++) begin
                if (alloc_grant[p] !== m_ans_grant[p]) fail($sformatf("port %0d grant %b, model %b", p, alloc_grant[p], m_ans_grant[p]));
                if (m_ans_grant[p] && int'(alloc_slot[p*SW +: SW]) != m_ans_slot[p])
                    fail($sformatf("port %0d slot %0d, model %0d", p, alloc_slot[p*SW +: SW], m_ans_slot[p]));
                grant_seen[p] = alloc_grant[p];
                grant_slot[p] = alloc_slot[p*SW +: SW];
            end

            // Allocate from the pointer
            for (int p = 0; p < NP; p++) begin
                m_exp_grant[p] = 0;
                if (alloc_req[p] && !m_rst[p]) begin
                    for (int step = 0; step < SLOTS; step++) begin
                        automatic int s = (m_alloc_ptr[p] + step) % SLOTS;
                        if (!m_exp_grant[p] && slot_free(p, s)) begin
                            m_exp_grant[p] = 1;
                            m_exp_slot[p] = s;
                        end
                    end
                    if (m_exp_grant[p]) begin
                        m_alloc_ptr[p] = (m_exp_slot[p] + 1) % SLOTS;
                        grants++;
                    end else begin
                        refusals++;
                    end
                end
            end

            // Check the decision against the store's state in the request cycle
            for (int p = 0; p < NP; p++) begin
                if ((dut.alloc_grant_next[p] !== m_exp_grant[p]) ||
                    (m_exp_grant[p] && int'(dut.alloc_slot_next[p*SW +: SW]) != m_exp_slot[p])) begin
                    $display("dut parse %h desc %h commit %h hold %h", dut.parse_reg, dut.desc_reg, dut.commit_mask, dut.hold_mask);
                    $display("dut commit valid %b port %h slot %h", dut.commit_valid_reg, dut.commit_port_reg, dut.commit_slot_reg);
                    for (int d = 0; d < ND; d++) $display("model dom %0d valid %b port %0d slot %0d", d, m_commit_valid[d], m_commit_port[d], m_commit_slot[d]);
                    for (int s = 0; s < SLOTS; s++) $display("model slot %0d parse %b desc %b commit %b held %b", s, m_parse[p][s], m_desc[p][s], slot_committed(p, s), slot_held(p, s));
                end
                m_ans_grant[p] = m_exp_grant[p];
                m_ans_slot[p] = m_exp_slot[p];
                if (m_exp_grant[p]) m_parse[p][m_exp_slot[p]] = 1;
            end

            // Check read responses
            for (int b = 0; b < NP; b++) begin
                if (rsp_valid[b] !== m_pipe2[b]) fail($sformatf("builder %0d rsp_valid %b, model %b", b, rsp_valid[b], m_pipe2[b]));
                if (m_pipe2[b]) begin
                    if (rsp_data[b*64 +: 64] !== m_pipe2_data[b])
                        fail($sformatf("builder %0d data %h, model %h", b, rsp_data[b*64 +: 64], m_pipe2_data[b]));
                    reads_checked++;
                end
            end

            // Accept the read of the builder offered each store, if it still asks that store
            for (int q = 0; q < NP; q++) begin
                automatic int b = m_offer_reader[q];
                accept[q] = 0;
                take[q] = 0;
                reader[q] = -1;
                if (m_offer_valid[q] && rd_valid[b] && !m_rst[b] && int'(rd_port[b*PW +: PW]) == q) begin
                    if (m_write_pending[q]) fail($sformatf("store %0d offered a read in a write cycle", q));
                    reader[q] = b;
                    accept[q] = 1;
                    take[q] = m_offer_new[q];
                    accept_data[q] = shadow[q][rd_slot[b*SW +: SW]][rd_index[b*6 +: 6]];
                end
            end
            for (int b = 0; b < NP; b++) begin
                exp_ready[b] = 0;
                for (int q = 0; q < NP; q++) begin
                    if (m_offer_valid[q] && m_offer_reader[q] == b) exp_ready[b] = 1;
                end
                if (rd_ready[b] !== exp_ready[b]) fail($sformatf("builder %0d rd_ready %b, model %b", b, rd_ready[b], exp_ready[b]));
                handshake[b] = rd_valid[b] && rd_ready[b];
                if (rd_valid[b] && !rd_ready[b] && !port_rst[b]) waits_for_owner++;
            end

            // Advance the read pipeline
            for (int b = 0; b < NP; b++) begin
                m_pipe2[b] = m_pipe1[b] && !m_rst[b];
                m_pipe2_data[b] = m_pipe1_data[b];
                m_pipe1[b] = 0;
            end
            for (int q = 0; q < NP; q++) begin
                if (accept[q]) begin
                    m_pipe1[reader[q]] = 1;
                    m_pipe1_data[reader[q]] = accept_data[q];
                end
            end

            // Update ownership
            for (int q = 0; q < NP; q++) begin
                if (m_owner_valid[q] && (hold_valid[m_owner[q]] || m_rst[m_owner[q]])) m_owner_valid[q] = 0;
                if (take[q]) begin
                    m_owner_valid[q] = 1;
                    m_owner[q] = reader[q];
                end
            end

            // Writes reach the store one cycle later
            for (int p = 0; p < NP; p++) begin
                m_write_pending[p] = wr_valid[p] && !m_rst[p];
                if (wr_valid[p] && !m_rst[p]) begin
                    shadow[p][wr_slot[p*SW +: SW]][wr_index[p*6 +: 6]] = wr_data[p*64 +: 64];
                end
            end

            // Offer each store for the next cycle, outside a write, to its owner if it asks now,
            // else round robin to a builder that asks now, which becomes the owner when it reads
            for (int q = 0; q < NP; q++) begin
                m_offer_valid[q] = 0;
                m_offer_new[q] = 0;
                if (!m_write_pending[q]) begin
                    if (m_owner_valid[q]) begin
                        automatic int b = m_owner[q];
                        m_offer_reader[q] = b;
                        m_offer_valid[q] = rd_valid[b] && !m_rst[b] && int'(rd_port[b*PW +: PW]) == q;
                    end else begin
                        for (int step = 0; step < NP; step++) begin
                            automatic int b = (m_rr_ptr[q] + step) % NP;
                            if (!m_offer_valid[q] && rd_valid[b] && !m_rst[b] && int'(rd_port[b*PW +: PW]) == q) begin
                                m_offer_valid[q] = 1;
                                m_offer_new[q] = 1;
                                m_offer_reader[q] = b;
                            end
                        end
                        if (m_offer_valid[q]) m_rr_ptr[q] = (m_offer_reader[q] + 1) % NP;
                    end
                end
            end

            // A BMCA command sees the descriptor holds from before this edge
            if (bm_valid) bm_desc_before = m_desc[bm_port][bm_slot];

            // End of frame
            for (int p = 0; p < NP; p++) begin
                if (done_valid[p] && $test$plusargs("DEBUG")) $display("%0d done port %0d slot %0d keep %b rst %b dut desc %h parse %h", cycle, p, done_slot[p*SW +: SW], done_keep[p], port_rst[p], dut.desc_reg, dut.parse_reg);
                if (done_valid[p]) begin
                    m_parse[p][done_slot[p*SW +: SW]] = 0;
                    if (done_keep[p]) m_desc[p][done_slot[p*SW +: SW]] = 1;
                end
            end

            // BMCA commit and release
            if (bm_valid && $test$plusargs("DEBUG")) $display("%0d bm port %0d slot %0d dom %0d commit %b desc %b dut desc %h valid %b port %h slot %h", cycle, bm_port, bm_slot, bm_dom, bm_commit, m_desc[bm_port][bm_slot], dut.desc_reg, dut.commit_valid_reg, dut.commit_port_reg, dut.commit_slot_reg);
            if (bm_valid) begin
                automatic int q = int'(bm_port);
                automatic int s = int'(bm_slot);
                automatic int d = int'(bm_dom);
                if (bm_commit && bm_desc_before) begin
                    m_commit_valid[d] = 1;
                    m_commit_port[d] = q;
                    m_commit_slot[d] = s;
                    commits++;
                end
                if (!bm_commit && !bm_desc_before && m_commit_valid[d] && m_commit_port[d] == q && m_commit_slot[d] == s) begin
                    m_commit_valid[d] = 0;
                    drops++;
                end
                m_desc[q][s] = 0;
            end

            // Builder holds
            for (int b = 0; b < NP; b++) begin
                if (hold_valid[b]) begin
                    m_hold_valid[b] = hold_set[b];
                    m_hold_port[b] = hold_port[b*PW +: PW];
                    m_hold_slot[b] = hold_slot[b*SW +: SW];
                end
            end

            // Port reset, which the store takes through a register
            for (int p = 0; p < NP; p++) begin
                if (m_rst[p]) begin
                    for (int s = 0; s < SLOTS; s++) begin
                        m_parse[p][s] = 0;
                        m_desc[p][s] = 0;
                    end
                    for (int d = 0; d < ND; d++) begin
                        if (m_commit_port[d] == p) m_commit_valid[d] = 0;
                    end
                    m_hold_valid[p] = 0;
                    m_exp_grant[p] = 0;
                    m_write_pending[p] = 0;
                end
            end
        end
        for (int p = 0; p < NP; p++) begin
            m_rst[p] = !rst_n || port_rst[p];
        end
    end

    // Stimulus state
    typedef struct {
        int port;
        int slot;
        int dom;
        int epoch;
        int ready;
    } pending_t;

    pending_t bm_queue[$];
    int       parse_state [NP];
    int       parse_slot [NP];
    int       parse_count [NP];
    int       parse_written [NP];
    int       write_gap [NP];
    int       build_state [NP];
    int       build_port [NP];
    int       build_slot [NP];
    int       build_len [NP];
    int       build_index [NP];
    int       build_wait [NP];
    int       reset_left [NP];
    int       frame_rate;
    bit       focus;
    int       bm_rate;
    int       run_cycles;
    int       seed;

    localparam P_IDLE = 0;
    localparam P_ASK = 1;
    localparam P_WRITE = 2;
    localparam P_DONE = 3;
    localparam P_WAIT = 4;
    localparam B_IDLE = 0;
    localparam B_READ = 1;
    localparam B_DRAIN = 2;
    localparam B_POST = 3;

    // Drive every input on the falling edge
    always @(negedge clk) begin
        if (rst_n) begin
            done_valid = '0;
            bm_valid = 1'b0;
            hold_valid = '0;

            // Port resets, a few cycles each
            for (int p = 0; p < NP; p++) begin
                if (reset_left[p] > 0) begin
                    reset_left[p]--;
                end else if ($urandom_range(4000) == 0) begin
                    reset_left[p] = $urandom_range(4, 1);
                    resets++;
                    port_epoch[p]++;
                end
                port_rst[p] = (reset_left[p] > 0);
            end

            for (int p = 0; p < NP; p++) begin
                wr_valid[p] = 1'b0;
                alloc_req[p] = 1'b0;
                if (write_gap[p] < 100) write_gap[p]++;

                // Parser of port p
                if (port_rst[p]) begin
                    parse_state[p] = P_IDLE;
                end else begin
                    case (parse_state[p])
                        P_IDLE: begin
                            if ((!focus || p == 0) && $urandom_range(frame_rate) == 0) begin
                                alloc_req[p] = 1'b1;
                                parse_state[p] = P_ASK;
                            end
                        end
                        P_ASK: begin
                            parse_state[p] = P_WAIT;
                        end
                        P_WAIT: begin
                            if (grant_seen[p]) begin
                                parse_slot[p] = grant_slot[p];
                                parse_count[p] = ($urandom_range(9) == 0) ? ENTRIES : $urandom_range(8);
                                parse_written[p] = 0;
                                parse_state[p] = (parse_count[p] == 0) ? P_DONE : P_WRITE;
                            end else begin
                                parse_state[p] = P_IDLE;
                            end
                        end
                        P_WRITE: begin
                            if (write_gap[p] >= 4 && $urandom_range(1) == 0) begin
                                wr_valid[p] = 1'b1;
                                wr_slot[p*SW +: SW] = parse_slot[p];
                                wr_index[p*6 +: 6] = parse_written[p];
                                wr_data[p*64 +: 64] = {$urandom, $urandom};
                                write_gap[p] = 0;
                                parse_written[p]++;
                                if (parse_written[p] == parse_count[p]) parse_state[p] = P_DONE;
                            end
                        end
                        P_DONE: begin
                            done_valid[p] = 1'b1;
                            done_slot[p*SW +: SW] = parse_slot[p];
                            done_keep[p] = ($urandom_range(3) != 0);
                            shadow_len[p][parse_slot[p]] = parse_count[p];
                            if (done_keep[p]) begin
                                bm_queue.push_back('{port: p, slot: parse_slot[p], dom: $urandom_range(ND - 1),
                                                     epoch: port_epoch[p], ready: cycle + 3});
                            end
                            parse_state[p] = P_IDLE;
                        end
                        default: parse_state[p] = P_IDLE;
                    endcase
                end
            end

            // BMCA, slow enough to fill the store now and then
            if (bm_queue.size() > 0 && bm_queue[0].ready <= cycle && $urandom_range(bm_rate) == 0) begin
                automatic pending_t item = bm_queue.pop_front();
                // Some stale descriptors still reach the store, as a port reset racing the BMCA would
                if ((item.epoch == port_epoch[item.port] && !port_rst[item.port]) || $urandom_range(1) == 0) begin
                    if (item.epoch != port_epoch[item.port]) stale_commands++;
                    bm_valid = 1'b1;
                    bm_port = item.port;
                    bm_slot = item.slot;
                    bm_dom = item.dom;
                    bm_commit = ($urandom_range(4) != 0);
                end
            end else if ($urandom_range(300) == 0) begin
                automatic int d = $urandom_range(ND - 1);
                if (m_commit_valid[d] && !port_rst[m_commit_port[d]]) begin
                    bm_valid = 1'b1;
                    bm_port = m_commit_port[d];
                    bm_slot = m_commit_slot[d];
                    bm_dom = d;
                    bm_commit = 1'b0;
                end
            end

            // Builders stream committed traces
            for (int b = 0; b < NP; b++) begin
                if (port_rst[b]) begin
                    build_state[b] = B_IDLE;
                    rd_valid[b] = 1'b0;
                    post_valid[b] = 1'b0;
                end else begin
                    if (handshake[b]) begin
                        handshake[b] = 0;
                        rd_valid[b] = 1'b0;
                        build_index[b]++;
                    end
                    case (build_state[b])
                        B_IDLE: begin
                            automatic int d = $urandom_range(ND - 1);
                            if ($urandom_range(60) == 0 && m_commit_valid[d]) begin
                                // Post the request first, a newer commit can free the slot before the take
                                post_valid[b] = 1'b1;
                                post_port[b*PW +: PW] = m_commit_port[d];
                                post_slot[b*SW +: SW] = m_commit_slot[d];
                                build_port[b] = m_commit_port[d];
                                build_slot[b] = m_commit_slot[d];
                                build_len[b] = shadow_len[m_commit_port[d]][m_commit_slot[d]];
                                build_wait[b] = ($urandom_range(3) == 0) ? $urandom_range(400, 40) : $urandom_range(6);
                                build_state[b] = B_POST;
                                posts++;
                            end
                        end
                        B_POST: begin
                            if (build_wait[b] > 0) begin
                                build_wait[b]--;
                            end else if ($urandom_range(15) == 0) begin
                                // Drop the request, as a stale port epoch does
                                post_valid[b] = 1'b0;
                                build_state[b] = B_IDLE;
                                post_drops++;
                            end else begin
                                // Take it, the builder's hold follows in the same cycle
                                post_valid[b] = 1'b0;
                                hold_valid[b] = 1'b1;
                                hold_set[b] = 1'b1;
                                hold_port[b*PW +: PW] = build_port[b];
                                hold_slot[b*SW +: SW] = build_slot[b];
                                build_index[b] = 0;
                                build_state[b] = B_READ;
                                if (!slot_committed(build_port[b], build_slot[b])) posted_uncommitted++;
                            end
                        end
                        B_READ: begin
                            if (build_index[b] >= build_len[b]) begin
                                build_wait[b] = $urandom_range(40, 3);
                                build_state[b] = B_DRAIN;
                            end else if (!rd_valid[b] && $urandom_range(3) != 0) begin
                                rd_valid[b] = 1'b1;
                                rd_port[b*PW +: PW] = build_port[b];
                                rd_slot[b*SW +: SW] = build_slot[b];
                                rd_index[b*6 +: 6] = build_index[b];
                            end
                        end
                        B_DRAIN: begin
                            if (build_wait[b] > 0) begin
                                build_wait[b]--;
                            end else begin
                                hold_valid[b] = 1'b1;
                                hold_set[b] = 1'b0;
                                build_state[b] = B_IDLE;
                            end
                        end
                        default: build_state[b] = B_IDLE;
                    endcase
                end
            end
        end
    end

    // Run
    initial begin
        if (!$value$plusargs("SEED=%d", seed)) seed = 1;
        if (!$value$plusargs("CYCLES=%d", run_cycles)) run_cycles = 200000;
        void'($urandom(seed));
        frame_rate = 40;
        bm_rate = 6;
        for (int p = 0; p < NP; p++) begin
            m_alloc_ptr[p] = 0;
            m_hold_valid[p] = 0;
            m_owner_valid[p] = 0;
            m_rr_ptr[p] = 0;
            m_exp_grant[p] = 0;
            m_ans_grant[p] = 0;
            m_rst[p] = 1;
            m_offer_valid[p] = 0;
            m_offer_new[p] = 0;
            m_offer_reader[p] = 0;
            m_write_pending[p] = 0;
            m_pipe1[p] = 0;
            m_pipe2[p] = 0;
            handshake[p] = 0;
            grant_seen[p] = 0;
            parse_state[p] = P_IDLE;
            build_state[p] = B_IDLE;
            reset_left[p] = 0;
            write_gap[p] = 100;
            port_epoch[p] = 0;
            for (int s = 0; s < SLOTS; s++) begin
                m_parse[p][s] = 0;
                m_desc[p][s] = 0;
                shadow_len[p][s] = 0;
            end
        end
        for (int d = 0; d < ND; d++) begin
            m_commit_valid[d] = 0;
            m_commit_port[d] = -1;
            m_commit_slot[d] = 0;
        end
        $display("tb_trace: seed %0d, %0d cycles, %0d ports", seed, run_cycles, NP);

        repeat (5) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;

        for (int phase = 0; phase < 5; phase++) begin
            // Alternate light traffic and a slow BMCA that fills the store, then let every builder
            // relay from port 0 while port 0 keeps receiving
            frame_rate = (phase % 2 == 0) ? 40 : 8;
            bm_rate = (phase % 2 == 0) ? 3 : 40;
            focus = (phase == 4);
            if (focus) frame_rate = 10;
            repeat (run_cycles / 5) @(posedge clk);
            $display("tb_trace: phase %0d done, %0d grants, %0d refused, %0d commits, %0d reads checked, %0d resets",
                     phase, grants, refusals, commits, reads_checked, resets);
        end

        // The run must have exercised every rule
        if (grants < 100) fail("too few allocations");
        if (refusals == 0) fail("the store never filled");
        if (commits < 20) fail("too few commits");
        if (drops == 0) fail("no commit was dropped");
        if (reads_checked < 200) fail("too few reads checked");
        if (resets == 0) fail("no port reset");
        if (waits_for_owner == 0) fail("no builder waited for a store");
        if (stale_commands == 0) fail("no stale BMCA command");
        if (posts < 50) fail("too few posted requests");
        if (post_drops == 0) fail("no posted request was dropped");
        if (posted_uncommitted == 0) fail("no posted request outlived its commit");
        $display("tb_trace: %0d dropped commits, %0d stale commands, %0d builder wait cycles", drops, stale_commands, waits_for_owner);
        $display("tb_trace: %0d slots per store, %0d posts, %0d dropped, %0d taken after their commit was replaced",
                 SLOTS, posts, post_drops, posted_uncommitted);
        $display("TEST PASSED");
        $finish;
    end

    // Watchdog
    initial begin
        #(WATCHDOG * 12.5);
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $fatal(1, "watchdog");
    end

endmodule
