// Egress editor checker

`include "atw_defs.vh"

module atw_edit_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    port_rst,
    input logic                    s_valid,
    input logic                    s_sof,
    input logic                    s_eof,
    input logic                    s_ready,
    input logic                    m_phy_tx_valid,
    input logic [`ATW_BEAT_W-1:0]  m_phy_tx_data,
    input logic                    m_phy_tx_sof,
    input logic                    m_phy_tx_eof,
    input logic                    m_phy_tx_err,
    input logic                    m_phy_tx_ready,
    input logic                    e_move,
    input logic                    cks_beat,
    input logic                    corr_beat,
    input logic [1:0]              corr_word,
    input logic                    p_edit,
    input logic                    edit_bad,
    input logic                    new_valid_reg,
    input logic                    cks_valid_reg,
    input logic                    origin_beat,
    input logic                    origin_valid_reg,
    input logic                    tx_sof,
    input logic                    mul_req_valid,
    input logic                    mul_req_ready,
    input logic [`ATW_MUL_A_W-1:0] mul_req_a,
    input logic [`ATW_MUL_B_W-1:0] mul_req_b,
    input logic [`ATW_ARITH_TAG_W-1:0] mul_req_tag
);

    logic in_open;
    logic phy_open = 1'b0;
    bit   released = 1'b0;

    // Track the open input frame
    always_ff @(posedge clk) begin
        if (!rst_n || port_rst) begin
            in_open <= 1'b0;
        end else if (s_valid && s_ready) begin
            in_open <= (s_sof || in_open) && !s_eof;
        end
    end

    // Follow PHY TX across core resets, which must close an open frame, from the first
    // reset release on
    always_ff @(posedge clk) begin
        if (rst_n) released <= 1'b1;
        if (m_phy_tx_valid && m_phy_tx_ready) begin
            phy_open <= (m_phy_tx_sof || phy_open) && !m_phy_tx_eof;
        end
    end

    // PHY TX never idles inside a frame
    a_phy_contiguous: assert property (@(posedge clk) disable iff (!released)
        phy_open |-> m_phy_tx_valid)
        else $error("atw_edit: idle cycle inside a PHY TX frame");

    // PHY TX frames run from sof to eof with nothing between them
    a_phy_nested: assert property (@(posedge clk) disable iff (!released)
        phy_open && m_phy_tx_valid |-> !m_phy_tx_sof)
        else $error("atw_edit: sof inside an open PHY TX frame");
    a_phy_headed: assert property (@(posedge clk) disable iff (!released)
        !phy_open && m_phy_tx_valid |-> m_phy_tx_sof)
        else $error("atw_edit: PHY TX beat outside a frame");

    // At least one idle cycle separates two PHY TX frames, whatever ready does
    a_phy_gap: assert property (@(posedge clk) disable iff (!released)
        m_phy_tx_valid && m_phy_tx_ready && m_phy_tx_eof |=> !m_phy_tx_valid)
        else $error("atw_edit: PHY TX beat in the cycle after an eof");

    // Compare the beat with the last one outside the property. The beat is a
    // slice of the edit line, which the property would copy whole at every
    // sampling point, and Verilator folds a plain flag back into the line
    // unless it is public.
    logic [`ATW_BEAT_W-1:0] phy_data_prev;
    logic                   phy_data_same /*verilator public_flat_rd*/;

    always_ff @(posedge clk) phy_data_prev <= m_phy_tx_data;

    assign phy_data_same = m_phy_tx_data == phy_data_prev;

    // An offered beat waits unchanged for ready
    a_phy_stable: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        m_phy_tx_valid && !m_phy_tx_ready |=>
            m_phy_tx_valid && phy_data_same && $stable(m_phy_tx_sof) &&
            $stable(m_phy_tx_eof) && $stable(m_phy_tx_err))
        else $error("atw_edit: PHY TX beat changed while not ready");

    // A reset inside a frame ends it with an error beat
    a_reset_abort: assert property (@(posedge clk) disable iff (!released)
        (port_rst || !rst_n) && phy_open && !(m_phy_tx_valid && m_phy_tx_ready) |=>
            m_phy_tx_valid && m_phy_tx_eof && m_phy_tx_err)
        else $error("atw_edit: reset did not end the open PHY TX frame");

    // A reset keeps a waiting sof offered, and only an eof beat with err follows it
    logic cut = 1'b0;
    logic open_after;

    assign open_after = (m_phy_tx_valid && m_phy_tx_ready) ?
        (m_phy_tx_sof || phy_open) && !m_phy_tx_eof : phy_open;

    always_ff @(posedge clk) begin
        cut <= (port_rst || !rst_n || cut) && (open_after || (m_phy_tx_valid && !m_phy_tx_ready));
    end

    a_reset_sof: assert property (@(posedge clk) disable iff (!released)
        (port_rst || !rst_n) && m_phy_tx_valid && !m_phy_tx_ready && m_phy_tx_sof |=>
            m_phy_tx_valid && m_phy_tx_sof && phy_data_same)
        else $error("atw_edit: reset withdrew an offered PHY TX sof");
    a_cut_close: assert property (@(posedge clk) disable iff (!released)
        cut && m_phy_tx_valid && m_phy_tx_ready && !m_phy_tx_eof |=>
            m_phy_tx_valid && m_phy_tx_eof && m_phy_tx_err)
        else $error("atw_edit: PHY TX frame cut by a reset goes on without its eof beat with err");

    // The input stream is contiguous and is not taken in reset
    a_in_contiguous: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        in_open |-> s_valid && !s_sof)
        else $error("atw_edit: idle or nested sof inside an input frame");
    a_in_reset: assert property (@(posedge clk) disable iff (!rst_n)
        port_rst |-> !s_ready)
        else $error("atw_edit: input taken during port reset");
    a_tsu_reset: assert property (@(posedge clk) disable iff (!rst_n)
        port_rst |-> !tx_sof)
        else $error("atw_edit: tx_sof during port reset");

    // The line is long enough for every edit whose residence is in range
    a_corr_ready: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        e_move && corr_beat && corr_word == 2'd0 && p_edit && !edit_bad |-> new_valid_reg)
        else $error("atw_edit: correctionField reached the edit stage before its new value");
    a_cks_ready: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        e_move && cks_beat && p_edit && !edit_bad |-> cks_valid_reg)
        else $error("atw_edit: UDP checksum reached the edit stage before its new value");
    a_origin_ready: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        e_move && origin_beat |-> origin_valid_reg)
        else $error("atw_edit: originTimestamp reached the edit stage before the departure time");

    // Each frame leaves PHY TX with as many beats as it entered with,
    // unless a port reset cut it
    int in_beats;
    int out_beats;
    int lengths[$];
    logic out_counted;

    // The assertion reads a registered copy of the oldest length, because a
    // queue named in a property is copied whole at every sampling point
    logic length_valid = 1'b0;
    int length_head;

    always_ff @(posedge clk) begin
        if (!rst_n || port_rst) begin
            in_beats <= 0;
            lengths.delete();
        end else if (s_valid && s_ready && (s_sof || in_open)) begin
            if (s_eof) begin
                lengths.push_back(in_beats + 1);
                in_beats <= 0;
            end else begin
                in_beats <= in_beats + 1;
            end
        end
        if (!rst_n || port_rst) begin
            out_counted <= 1'b0;
            out_beats <= 0;
        end else if (m_phy_tx_valid && m_phy_tx_ready) begin
            if (m_phy_tx_sof && !cut) begin
                out_counted <= 1'b1;
            end
            if (m_phy_tx_eof) begin
                out_beats <= 0;
                if ((m_phy_tx_sof || out_counted) && lengths.size() != 0) begin
                    void'(lengths.pop_front());
                end
                out_counted <= 1'b0;
            end else begin
                out_beats <= out_beats + 1;
            end
        end

        // Copy the oldest length after the update
        length_valid <= lengths.size() != 0;
        if (lengths.size() != 0) begin
            length_head <= lengths[0];
        end
    end

    a_phy_length: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        m_phy_tx_valid && m_phy_tx_ready && m_phy_tx_eof && (m_phy_tx_sof || out_counted) |->
            length_valid && out_beats + 1 == length_head)
        else $error("atw_edit: PHY TX frame of %0d beats, %0d entered", out_beats + 1,
                    length_valid ? length_head : 0);

    // A multiply request holds its operands until it is taken
    a_mul_hold: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
        mul_req_valid && !mul_req_ready |=>
            mul_req_valid && $stable(mul_req_a) && $stable(mul_req_b) && $stable(mul_req_tag))
        else $error("atw_edit: multiply request dropped or changed before it was taken");

endmodule

bind atw_edit atw_edit_chk u_atw_edit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_rst      (port_rst),
    .s_valid       (s_valid),
    .s_sof         (s_sof),
    .s_eof         (s_eof),
    .s_ready       (s_ready),
    .m_phy_tx_valid(m_phy_tx_valid),
    .m_phy_tx_data (m_phy_tx_data),
    .m_phy_tx_sof  (m_phy_tx_sof),
    .m_phy_tx_eof  (m_phy_tx_eof),
    .m_phy_tx_err  (m_phy_tx_err),
    .m_phy_tx_ready(m_phy_tx_ready),
    .e_move        (e_move),
    .cks_beat      (cks_beat),
    .corr_beat     (corr_beat),
    .corr_word     (corr_word),
    .p_edit          (p_edit),
    .edit_bad        (edit_bad),
    .new_valid_reg   (new_valid_reg),
    .cks_valid_reg   (cks_valid_reg),
    .origin_beat     (origin_beat),
    .origin_valid_reg(origin_valid_reg),
    .tx_sof          (tx_sof),
    .mul_req_valid   (mul_req_valid),
    .mul_req_ready   (mul_req_ready),
    .mul_req_a       (mul_req_a),
    .mul_req_b       (mul_req_b),
    .mul_req_tag     (mul_req_tag)
);

module atw_edit_rate_chk #(
    parameter PLANS = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             port_rst,
    input logic [PLANS-1:0] bump,
    input logic [PLANS-1:0] step_due_reg,
    input logic [PLANS-1:0] step_owed_reg,
    input logic [PLANS-1:0] phase_owed_reg,
    input logic [PLANS-1:0] hit,
    input logic [PLANS-1:0] phase_add,
    input logic [PLANS-1:0] sent_reg,
    input logic [PLANS-1:0] issued_reg,
    input logic             sent_valid,
    input logic             head_plan
);

    localparam OFFSETS = 9;

    int cycle;
    int issue_before_sof_count;
    int issue_at_sof_count;
    int issue_after_sof_count;
    int nearest_before;
    int nearest_after;
    int product_owes_phase_count;
    int product_before_sof_count;
    int product_offset_count[OFFSETS];

    logic [PLANS-1:0] sent_last;
    logic [PLANS-1:0] issued_last;
    logic [PLANS-1:0] sent_rose_last;
    logic [PLANS-1:0] issue_rose_last;
    logic [PLANS-1:0] sent_seen;
    logic [PLANS-1:0] issue_seen;
    int               sent_cycle[PLANS];
    int               issue_cycle[PLANS];
    logic [PLANS-1:0] sof_seen;
    int               sof_cycle[PLANS];

    // Both flags rise one cycle after their event, so the rises line up as the events do
    wire  [PLANS-1:0] sent_rose = sent_reg & ~sent_last;
    wire  [PLANS-1:0] issue_rose = issued_reg & ~issued_last;
    wire  [PLANS-1:0] issue_before_sof = issue_rose_last & sent_rose;
    wire  [PLANS-1:0] issue_at_sof = issue_rose & sent_rose;
    wire  [PLANS-1:0] issue_after_sof = sent_rose_last & issue_rose;
    wire  [PLANS-1:0] sof;
    wire  [PLANS-1:0] product_owes_phase = hit & phase_add;

    // The running sum takes one term per plan and cycle, so two that met would lose one
    for (genvar p = 0; p < PLANS; p++) begin : g_plan
        a_step_phase: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
            step_due_reg[p] |-> !phase_add[p])
            else $error("atw_edit_rate: cycle step and phase added in the same cycle");
        a_owed_once: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
            hit[p] |-> !step_owed_reg[p] && !phase_owed_reg[p])
            else $error("atw_edit_rate: product displaced a term that was already owed");
        a_phase_owed: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
            phase_owed_reg[p] |-> !step_due_reg[p] && !step_owed_reg[p] && !phase_add[p])
            else $error("atw_edit_rate: owed phase met another term");
        a_phase_sent: assert property (@(posedge clk) disable iff (!rst_n || port_rst)
            phase_add[p] |-> sent_reg[p] && !bump[p])
            else $error("atw_edit_rate: phase added to a plan whose sof has not left");

        // Multiplier request around the sof of its own frame
        c_issue_before_sof: cover property (@(posedge clk) disable iff (!rst_n || port_rst)
            issue_before_sof[p]);
        c_issue_at_sof: cover property (@(posedge clk) disable iff (!rst_n || port_rst)
            issue_at_sof[p]);
        c_issue_after_sof: cover property (@(posedge clk) disable iff (!rst_n || port_rst)
            issue_after_sof[p]);

        // Product in the cycle the phase is added, which owes the phase for a cycle
        c_product_owes_phase: cover property (@(posedge clk) disable iff (!rst_n || port_rst)
            product_owes_phase[p]);

        assign sof[p] = sent_valid && head_plan == p[0];
    end

    // Track the rises of both flags
    always_ff @(posedge clk) begin
        if (!rst_n || port_rst) begin
            sent_last       <= '0;
            issued_last     <= '0;
            sent_rose_last  <= '0;
            issue_rose_last <= '0;
        end else begin
            sent_last       <= sent_reg;
            issued_last     <= issued_reg;
            sent_rose_last  <= sent_rose;
            issue_rose_last <= issue_rose;
        end
    end

    // Count the cover hits beside the cover properties. The builds leave out --coverage-user,
    // and without it the simulator never runs the action of a cover.
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            cycle                  <= 0;
            issue_before_sof_count <= 0;
            issue_at_sof_count     <= 0;
            issue_after_sof_count  <= 0;
            product_owes_phase_count <= 0;
        end else begin
            cycle <= cycle + 1;
            if (!port_rst) begin
                issue_before_sof_count <= issue_before_sof_count + $countones(issue_before_sof);
                issue_at_sof_count     <= issue_at_sof_count + $countones(issue_at_sof);
                issue_after_sof_count  <= issue_after_sof_count + $countones(issue_after_sof);
                product_owes_phase_count <= product_owes_phase_count + $countones(product_owes_phase);
            end
        end
    end

    // Count the products by their cycle after the sof of their plan left
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            product_before_sof_count <= 0;
            product_offset_count     <= '{default: 0};
        end
        if (!rst_n || port_rst) begin
            sof_seen  <= '0;
            sof_cycle <= '{default: 0};
        end else begin
            for (int p = 0; p < PLANS; p++) begin
                int offset;

                // Forget the sof once a new frame opens the plan
                if (sof[p]) begin
                    sof_seen[p]  <= 1'b1;
                    sof_cycle[p] <= cycle;
                end else if (!sent_reg[p]) begin
                    sof_seen[p] <= 1'b0;
                end

                offset = sof[p] ? 0 : cycle - sof_cycle[p];
                if (hit[p] && !sof[p] && !sof_seen[p]) begin
                    product_before_sof_count <= product_before_sof_count + 1;
                end else if (hit[p] && offset < OFFSETS) begin
                    product_offset_count[offset] <= product_offset_count[offset] + 1;
                end
            end
        end
    end

    // Keep the nearest request on each side of its sof
    always_ff @(posedge clk) begin
        if (!rst_n || port_rst) begin
            sent_seen   <= '0;
            issue_seen  <= '0;
            sent_cycle  <= '{default: 0};
            issue_cycle <= '{default: 0};
            if (!rst_n) begin
                nearest_before <= 0;
                nearest_after  <= 0;
            end
        end else begin
            int lead;
            int lag;
            lead = nearest_before;
            lag  = nearest_after;
            for (int p = 0; p < PLANS; p++) begin
                int distance;

                // Forget a plan that a new frame has opened
                if (!sent_reg[p]) sent_seen[p] <= 1'b0;
                if (!issued_reg[p]) issue_seen[p] <= 1'b0;

                if (sent_rose[p]) begin
                    sent_seen[p]  <= 1'b1;
                    sent_cycle[p] <= cycle;
                end
                if (issue_rose[p]) begin
                    issue_seen[p]  <= 1'b1;
                    issue_cycle[p] <= cycle;
                end

                // Measure once both have happened
                distance = 0;
                if (sent_rose[p] && issue_seen[p]) distance = issue_cycle[p] - cycle;
                if (issue_rose[p] && sent_seen[p]) distance = cycle - sent_cycle[p];
                if (distance < 0 && (lead == 0 || -distance < lead)) lead = -distance;
                if (distance > 0 && (lag == 0 || distance < lag)) lag = distance;
            end
            nearest_before <= lead;
            nearest_after  <= lag;
        end
    end

endmodule

bind atw_edit_rate atw_edit_rate_chk #(
    .PLANS(PLANS)
) u_atw_edit_rate_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .port_rst  (port_rst),
    .bump      (bump),
    .step_due_reg(step_due_reg),
    .step_owed_reg(step_owed_reg),
    .phase_owed_reg(phase_owed_reg),
    .hit       (hit),
    .phase_add (phase_add),
    .sent_reg  (sent_reg),
    .issued_reg(issued_reg),
    .sent_valid(sent_valid),
    .head_plan (head_plan)
);
