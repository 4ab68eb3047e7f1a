// BMCA checker

`include "atw_defs.vh"

module atw_bmca_chk #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [NUM_PORTS-1:0]                         port_rst,
    input logic [NUM_DOMAINS-1:0]                       dom_rst,
    input logic [NUM_PORTS-1:0]                         as_capable,
    input logic [NUM_PORTS-1:0]                         desc_valid,
    input logic [NUM_PORTS-1:0]                         desc_req,
    input logic [NUM_PORTS-1:0]                         desc_grant,
    input logic [NUM_PORTS-1:0]                         ann_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]            ann_data,
    input logic [NUM_PORTS-1:0]                         ann_ready,
    input logic [NUM_PORTS-1:0]                         sig_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]            sig_data,
    input logic [NUM_PORTS-1:0]                         sig_ready,
    input logic                                         tr_valid,
    input logic                                         tr_commit,
    input logic [NUM_DOMAINS-1:0]                       cfg_gm,
    input logic [NUM_DOMAINS-1:0]                       cfg_auto,
    input logic [NUM_DOMAINS-1:0]                       auto_gm,
    input logic [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input logic [NUM_DOMAINS-1:0]                       is_gm
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam QW = `ATW_TXREQ_W;
    localparam RW = `ATW_ROLE_W;

    // A descriptor fetch takes 7 cycles from grant to grant, the grant coming one cycle after
    // the request, plus the wait for the read port
    localparam FETCH = 7 + `ATW_DS_WORDS + `ATW_DP_WORDS;

    // One descriptor at a time
    a_desc_onehot: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(desc_req));
    a_desc_grant_valid: assert property (@(posedge clk) disable iff (!rst_n)
        (desc_grant & ~desc_valid) == '0);
    a_desc_grant_req: assert property (@(posedge clk) disable iff (!rst_n)
        (desc_grant & ~desc_req) == '0);

    logic [ND-1:0]         is_gm_prev;
    logic [ND-1:0]         gm_choice_prev;
    logic [ND*NP*RW-1:0]   role_prev;

    always_ff @(posedge clk) begin
        is_gm_prev <= is_gm;
        gm_choice_prev <= ((cfg_auto & auto_gm) | (~cfg_auto & cfg_gm)) & ~dom_rst;
        role_prev <= role;
    end

    genvar p;
    genvar d;
    generate
        for (d = 0; d < ND; d = d + 1) begin : g_dom
            logic [NP-1:0] slave_ports;

            for (p = 0; p < NP; p = p + 1) begin : g_slave
                assign slave_ports[p] = (role[(d*NP + p)*RW +: RW] == `ATW_ROLE_SLAVE);
            end

            a_gm_flag: assert property (@(posedge clk) disable iff (!rst_n)
                is_gm[d] == gm_choice_prev[d]);

            // External configuration puts at most one slave port in force
            a_one_slave: assert property (@(posedge clk) disable iff (!rst_n)
                !$past(cfg_auto[d]) |-> $onehot0(slave_ports));
        end

        for (p = 0; p < NP; p = p + 1) begin : g_port
            logic [QW-1:0]            ann_request;
            logic [QW-1:0]            sig_request;
            logic [QW-1:0]            ann_prev;
            logic [QW-1:0]            sig_prev;
            logic                     ann_waiting;
            logic                     sig_waiting;
            logic [`ATW_DOM_W-1:0]    ann_dom /*verilator public_flat_rd*/;
            logic [RW-1:0]            ann_role;

            // Decode the requests outside the properties. A property that
            // names a request bus copies all of it at every sampling point,
            // and Verilator folds plain flags back into the bus unless they
            // are public.
            logic ann_same        /*verilator public_flat_rd*/;
            logic sig_same        /*verilator public_flat_rd*/;
            logic ann_type_ok     /*verilator public_flat_rd*/;
            logic sig_type_ok     /*verilator public_flat_rd*/;
            logic ann_flags_ok    /*verilator public_flat_rd*/;
            logic ann_trace_empty /*verilator public_flat_rd*/;

            assign ann_request = ann_data[p*QW +: QW];
            assign sig_request = sig_data[p*QW +: QW];
            assign ann_dom = ann_request[`ATW_Q_DOM];
            assign ann_role = role_prev[(ann_dom*NP + p)*RW +: RW];

            assign ann_same = ann_request == ann_prev;
            assign sig_same = sig_request == sig_prev;
            assign ann_type_ok = ann_request[`ATW_Q_TYPE] == `ATW_MSG_ANNOUNCE &&
                                 ann_request[`ATW_Q_HANDLE] == {4'd0, ann_dom, `ATW_MSG_ANNOUNCE, `ATW_ENG_BMCA} &&
                                 {1'b0, ann_dom} < 3'(ND);
            assign sig_type_ok = sig_request[`ATW_Q_TYPE] == `ATW_MSG_SIGNALING &&
                                 sig_request[`ATW_Q_HANDLE] == {4'd0, sig_request[`ATW_Q_DOM], `ATW_MSG_SIGNALING, `ATW_ENG_BMCA};
            assign ann_flags_ok = ann_request[`ATW_Q_TR_VALID] != ann_request[`ATW_Q_TR_OVERFLOW];
            assign ann_trace_empty = ann_request[`ATW_Q_TR_VALID] && ann_request[`ATW_Q_TR_LEN] == 7'd0;

            // Requests hold until taken
            always_ff @(posedge clk) begin
                ann_waiting <= rst_n && ann_valid[p] && !ann_ready[p];
                sig_waiting <= rst_n && sig_valid[p] && !sig_ready[p];
                ann_prev <= ann_request;
                sig_prev <= sig_request;
            end

            a_ann_hold: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                ann_waiting |-> ann_valid[p] && ann_same);
            a_sig_hold: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                sig_waiting |-> sig_valid[p] && sig_same);

            // Announce and Signaling descriptors are granted within NUM_PORTS fetches
            a_desc_wait: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                desc_valid[p] |-> ##[0:NP*FETCH] desc_grant[p])
                else $error("atw_bmca: descriptor of port %0d waited more than %0d cycles", p, NP * FETCH);

            // Request contents
            a_ann_type: assert property (@(posedge clk) disable iff (!rst_n)
                ann_valid[p] |-> ann_type_ok);
            a_sig_type: assert property (@(posedge clk) disable iff (!rst_n)
                sig_valid[p] |-> sig_type_ok);

            a_ann_trace_flags: assert property (@(posedge clk) disable iff (!rst_n)
                ann_valid[p] |-> ann_flags_ok);
            a_gm_announce: assert property (@(posedge clk) disable iff (!rst_n)
                ann_valid[p] && !$past(ann_valid[p]) && is_gm_prev[ann_dom] |-> ann_trace_empty);

            // Announce leaves only master ports
            a_ann_master: assert property (@(posedge clk) disable iff (!rst_n)
                ann_valid[p] && !$past(ann_valid[p]) |-> ann_role == `ATW_ROLE_MASTER);

            // A port in reset or without asCapable is disabled
            for (d = 0; d < ND; d = d + 1) begin : g_role
                a_role_disabled: assert property (@(posedge clk) disable iff (!rst_n)
                    $past(port_rst[p] || !as_capable[p]) |-> role[(d*NP + p)*RW +: RW] == `ATW_ROLE_DISABLED);
            end
        end
    endgenerate

endmodule

bind atw_bmca atw_bmca_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_bmca_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_rst      (port_rst_reg),
    .dom_rst       (dom_rst),
    .as_capable    (as_capable),
    .desc_valid    (desc_valid),
    .desc_req      (desc_req),
    .desc_grant    (desc_grant),
    .ann_valid     (ann_valid),
    .ann_data      (ann_data),
    .ann_ready     (ann_ready),
    .sig_valid     (sig_valid),
    .sig_data      (sig_data),
    .sig_ready     (sig_ready),
    .tr_valid      (tr_valid),
    .tr_commit     (tr_commit),
    .cfg_gm        (cfg_gm),
    .cfg_auto      (cfg_auto),
    .auto_gm       (auto_gm),
    .role          (role),
    .is_gm         (is_gm)
);

// Bodies of the posted Announce and Signaling messages
module atw_bmca_tx_chk #(
    parameter NUM_DOMAINS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ann_post,
    input logic                     sig_post,
    input logic [1:0]               scan_d,
    input logic [NUM_DOMAINS-1:0]   is_gm,
    input logic [`ATW_BODY_W-1:0]   ann_body,
    input logic [`ATW_BODY_W-1:0]   sig_body,
    input logic                     stage_busy
);

    logic [7:0] sig_flags;

    // Decode the bodies outside the properties, so they sample two public
    // flags and not both bodies
    logic sig_tlv_ok  /*verilator public_flat_rd*/;
    logic ann_gm_ok   /*verilator public_flat_rd*/;

    assign sig_flags = sig_body[`ATW_B_SIG_FLAGS];
    assign sig_tlv_ok = sig_body[`ATW_B_SIG_SUBTYPE] == 8'h04 ||
                        (sig_body[`ATW_B_SIG_SUBTYPE] == 8'h02 &&
                         sig_body[`ATW_B_SIG_INT0] == 8'h80 && sig_body[`ATW_B_SIG_INT1] == 8'h80 &&
                         sig_body[`ATW_B_SIG_INT2] == 8'h80 && sig_flags[7:3] == 5'd0 &&
                         sig_flags[1:0] == 2'b11);
    assign ann_gm_ok = ann_body[`ATW_B_STEPS] == 16'd0 && ann_body[`ATW_B_TR_LEN] == 7'd0;

    // Signaling carries the gPTP-capable TLV or an interval request that keeps every interval
    a_sig_tlv: assert property (@(posedge clk) disable iff (!rst_n)
        sig_post |-> sig_tlv_ok);
    a_gm_steps: assert property (@(posedge clk) disable iff (!rst_n)
        ann_post && is_gm[scan_d] |-> ann_gm_ok);

    // One body at a time goes to the writer
    a_one_post: assert property (@(posedge clk) disable iff (!rst_n)
        !(ann_post && sig_post) && !((ann_post || sig_post) && stage_busy));

endmodule

bind atw_bmca_tx atw_bmca_tx_chk #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_bmca_tx_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ann_post  (ann_post),
    .sig_post  (sig_post),
    .scan_d    (scan_d),
    .is_gm     (is_gm),
    .ann_body  (ann_body),
    .sig_body  (sig_body),
    .stage_busy(stage_busy)
);

module atw_bmca_rx_chk #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_PORTS-1:0]               port_rst,
    input logic [NUM_DOMAINS-1:0]             dom_rst,
    input logic [NUM_DOMAINS-1:0]             cfg_auto,
    input logic                               tr_valid,
    input logic                               tr_commit,
    input logic                               eval_valid_reg,
    input logic                               eval_record,
    input logic [NUM_DOMAINS*NUM_PORTS-1:0]   nbr_gptp,
    input logic [NUM_DOMAINS*NUM_PORTS-1:0]   nbr_one_step
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;

    // Commits come only from a recorded Announce
    a_commit_recorded: assert property (@(posedge clk) disable iff (!rst_n)
        tr_valid && tr_commit |-> $past(eval_valid_reg && eval_record));

    genvar p;
    genvar d;
    generate
        for (d = 0; d < ND; d = d + 1) begin : g_dom
            for (p = 0; p < NP; p = p + 1) begin : g_port
                // Port and domain resets forget what the neighbour told
                a_reset_clears: assert property (@(posedge clk) disable iff (!rst_n)
                    $past(port_rst[p] || dom_rst[d]) |->
                        !nbr_gptp[d*NP + p] && !nbr_one_step[d*NP + p]);
            end
        end
    endgenerate

endmodule

bind atw_bmca_rx atw_bmca_rx_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_bmca_rx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_rst      (port_rst),
    .dom_rst       (dom_rst),
    .cfg_auto      (cfg_auto),
    .tr_valid      (tr_valid),
    .tr_commit     (tr_commit),
    .eval_valid_reg(eval_valid),
    .eval_record   (eval_record),
    .nbr_gptp      (nbr_gptp),
    .nbr_one_step  (nbr_one_step)
);

module atw_bmca_cmp_chk #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_PORTS-1:0]               port_rst,
    input logic [NUM_DOMAINS-1:0]             dom_rst,
    input logic [NUM_DOMAINS-1:0]             cfg_auto,
    input logic [NUM_DOMAINS-1:0]             sync_loss,
    input logic [NUM_DOMAINS-1:0]             ptsf_excused,
    input logic [NUM_DOMAINS-1:0]             new_gm_reg,
    input logic [NUM_DOMAINS-1:0]             gm_change,
    input logic [NUM_DOMAINS*32-1:0]          excuse_left_reg,
    input logic [NUM_DOMAINS*NUM_PORTS-1:0]   stored,
    input logic [NUM_DOMAINS*NUM_PORTS-1:0]   demote
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;

    genvar p;
    genvar d;
    generate
        for (d = 0; d < ND; d = d + 1) begin : g_dom
            // Loss of Sync always counts against the slave port
            a_loss_not_excused: assert property (@(posedge clk) disable iff (!rst_n)
                ptsf_excused[d] |-> !sync_loss[d]);

            // The excuse after a grandmaster change ends when its count runs out
            a_excuse_bounded: assert property (@(posedge clk) disable iff (!rst_n)
                new_gm_reg[d] && (excuse_left_reg[d*32 +: 32] == 32'd0) && !gm_change[d] |=> !new_gm_reg[d]);

            for (p = 0; p < NP; p = p + 1) begin : g_port
                // Resets and a removed vector restore the port
                a_demote_reset: assert property (@(posedge clk) disable iff (!rst_n)
                    $past(port_rst[p] || dom_rst[d]) |-> !demote[d*NP + p]);
                a_demote_stored: assert property (@(posedge clk) disable iff (!rst_n)
                    demote[d*NP + p] |-> $past(stored[d*NP + p]));

                // Only a domain that chooses its own roles demotes a port
                a_demote_auto: assert property (@(posedge clk) disable iff (!rst_n)
                    demote[d*NP + p] |-> $past(cfg_auto[d]));
            end
        end
    endgenerate

endmodule

bind atw_bmca_cmp atw_bmca_cmp_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_bmca_cmp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .port_rst       (port_rst),
    .dom_rst        (dom_rst),
    .cfg_auto       (cfg_auto),
    .sync_loss      (sync_loss),
    .ptsf_excused   (ptsf_excused),
    .new_gm_reg     (new_gm_reg),
    .gm_change      (gm_change),
    .excuse_left_reg(excuse_left_reg),
    .stored         (stored),
    .demote         (demote)
);
