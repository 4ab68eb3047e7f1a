// PathTrace store checker

`include "atw_defs.vh"

module atw_trace_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_PORTS-1:0]             port_rst,
    input logic [NUM_PORTS-1:0]             alloc_req,
    input logic [NUM_PORTS-1:0]             alloc_grant,
    input logic [NUM_PORTS*3-1:0]           alloc_slot,
    input logic [NUM_PORTS-1:0]             wr_valid,
    input logic [NUM_PORTS*3-1:0]           wr_slot,
    input logic [NUM_PORTS-1:0]             wbuf_ready,
    input logic [NUM_PORTS-1:0]             done_valid,
    input logic [NUM_PORTS*3-1:0]           done_slot,
    input logic [NUM_PORTS-1:0]             rd_valid,
    input logic [NUM_PORTS-1:0]             rd_ready,
    input logic [NUM_PORTS-1:0]             rsp_valid,
    input logic [`ATW_MAX_PORTS*8-1:0]      parse_reg,
    input logic [`ATW_MAX_PORTS*8-1:0]      desc_reg,
    input logic [`ATW_MAX_PORTS*8-1:0]      commit_mask,
    input logic [`ATW_MAX_PORTS*8-1:0]      hold_mask
);

    localparam NP = NUM_PORTS;
    localparam PW = `ATW_PORT_W;

    // Slot bookkeeping stays consistent
    a_parse_desc_disjoint: assert property (@(posedge clk) disable iff (!rst_n)
        (parse_reg & desc_reg) == '0);
    a_desc_commit_disjoint: assert property (@(posedge clk) disable iff (!rst_n)
        (desc_reg & commit_mask) == '0);

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_port
            logic [5:0] grant_index;
            logic [5:0] write_index;
            logic [5:0] done_index;
            logic [3:0] outstanding;
            logic       granted_prev;
            logic [5:0] granted_index;

            assign grant_index = {p[PW-1:0], alloc_slot[p*3 +: 3]};
            assign write_index = {p[PW-1:0], wr_slot[p*3 +: 3]};
            assign done_index = {p[PW-1:0], done_slot[p*3 +: 3]};

            // Grant answers a request of the same cycle
            a_grant_with_req: assert property (@(posedge clk) disable iff (!rst_n)
                alloc_grant[p] |-> alloc_req[p] && !port_rst[p]);

            // Never allocate a slot that is held, committed or being parsed
            a_grant_free: assert property (@(posedge clk) disable iff (!rst_n)
                alloc_grant[p] |-> !parse_reg[grant_index] && !desc_reg[grant_index] &&
                                   !commit_mask[grant_index] && !hold_mask[grant_index]);
            a_grant_owned: assert property (@(posedge clk) disable iff (!rst_n)
                granted_prev |-> parse_reg[granted_index]);

            always_ff @(posedge clk) begin
                granted_prev <= rst_n && alloc_grant[p];
                granted_index <= grant_index;
            end

            // Writes and end of frame name a slot the parser owns
            a_write_owned: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                wr_valid[p] |-> parse_reg[write_index]);
            a_done_owned: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                done_valid[p] |-> parse_reg[done_index]);

            // No write is lost
            a_write_kept: assert property (@(posedge clk) disable iff (!rst_n)
                wr_valid[p] && !port_rst[p] |-> wbuf_ready[p]);
            a_write_rate: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                wr_valid[p] |=> !wr_valid[p] ##1 !wr_valid[p] ##1 !wr_valid[p]);

            // Responses follow granted reads only
            a_ready_needs_valid: assert property (@(posedge clk) disable iff (!rst_n)
                rd_ready[p] |-> rd_valid[p]);
            a_read_answered: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                rd_valid[p] && rd_ready[p] |-> ##2 rsp_valid[p]);

            always_ff @(posedge clk) begin
                if (!rst_n || port_rst[p]) begin
                    outstanding <= '0;
                end else begin
                    outstanding <= outstanding + 4'(rd_valid[p] && rd_ready[p]) - 4'(rsp_valid[p]);
                end
            end

            a_rsp_after_read: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                rsp_valid[p] |-> outstanding != 0);
        end
    endgenerate

endmodule

bind atw_trace atw_trace_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_trace_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_rst   (port_rst),
    .alloc_req  (alloc_req),
    .alloc_grant(alloc_grant),
    .alloc_slot (alloc_slot),
    .wr_valid   (wr_valid),
    .wr_slot    (wr_slot),
    .wbuf_ready (wbuf_ready),
    .done_valid (done_valid),
    .done_slot  (done_slot),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rsp_valid  (rsp_valid),
    .parse_reg  (parse_reg),
    .desc_reg   (desc_reg),
    .commit_mask(commit_mask),
    .hold_mask  (hold_mask)
);
