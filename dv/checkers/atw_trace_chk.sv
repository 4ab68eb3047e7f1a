// PathTrace store checker

`include "atw_defs.vh"

module atw_trace_chk #(
    parameter NUM_PORTS = 4,
    parameter SLOTS     = 8,
    parameter SW        = `ATW_TRACE_SLOT_W,
    parameter SPAN      = 1 << SW
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_PORTS-1:0]             port_rst,
    input logic [NUM_PORTS-1:0]             alloc_req,
    input logic [NUM_PORTS-1:0]             alloc_grant,
    input logic [NUM_PORTS*SW-1:0]          alloc_slot,
    input logic [NUM_PORTS-1:0]             wr_valid,
    input logic [NUM_PORTS*SW-1:0]          wr_slot,
    input logic [NUM_PORTS-1:0]             wbuf_ready,
    input logic [NUM_PORTS-1:0]             done_valid,
    input logic [NUM_PORTS*SW-1:0]          done_slot,
    input logic [NUM_PORTS-1:0]             rd_valid,
    input logic [NUM_PORTS-1:0]             rd_ready,
    input logic [NUM_PORTS*`ATW_PORT_W-1:0] rd_port,
    input logic [NUM_PORTS-1:0]             store_accept,
    input logic [NUM_PORTS-1:0]             wbuf_valid,
    input logic [NUM_PORTS-1:0]             rsp_valid,
    input logic [NUM_PORTS-1:0]             hold_valid,
    input logic [NUM_PORTS*`ATW_PORT_W-1:0] hold_port,
    input logic [NUM_PORTS*SW-1:0]          hold_slot,
    input logic [NUM_PORTS-1:0]             hold_set,
    input logic [NUM_PORTS-1:0]             post_valid,
    input logic [NUM_PORTS*`ATW_PORT_W-1:0] post_port,
    input logic [NUM_PORTS*SW-1:0]          post_slot,
    input logic [`ATW_MAX_PORTS*SPAN-1:0]   parse_reg,
    input logic [`ATW_MAX_PORTS*SPAN-1:0]   desc_reg,
    input logic [`ATW_MAX_PORTS*SPAN-1:0]   commit_mask,
    input logic [`ATW_MAX_PORTS*SPAN-1:0]   hold_mask
);

    localparam NP = NUM_PORTS;
    localparam PW = `ATW_PORT_W;

    // The unit testbench overfills the store on purpose, with no bound on queued descriptors
    bit overfill;
    initial overfill = $test$plusargs("TRACE_OVERFILL");

    // Slots named by a posted Announce or by a builder from its take to its release
    logic [NP-1:0]               build_valid;
    logic [NP*PW-1:0]            build_port;
    logic [NP*SW-1:0]            build_slot;
    logic [`ATW_MAX_PORTS*SPAN-1:0] named;

    always_ff @(posedge clk) begin
        for (int b = 0; b < NP; b++) begin
            if (!rst_n || port_rst[b]) begin
                build_valid[b] <= 1'b0;
            end else if (hold_valid[b]) begin
                build_valid[b]           <= hold_set[b];
                build_port[b*PW +: PW]   <= hold_port[b*PW +: PW];
                build_slot[b*SW +: SW]   <= hold_slot[b*SW +: SW];
            end
        end
    end

    always_comb begin
        named = '0;
        for (int b = 0; b < NP; b++) begin
            if (post_valid[b] && post_port[b*PW +: PW] < NP) begin
                named[{post_port[b*PW +: PW], post_slot[b*SW +: SW]}] = 1'b1;
            end
            if (hold_valid[b] && hold_set[b] && hold_port[b*PW +: PW] < NP) begin
                named[{hold_port[b*PW +: PW], hold_slot[b*SW +: SW]}] = 1'b1;
            end
            if (build_valid[b] && build_port[b*PW +: PW] < NP) begin
                named[{build_port[b*PW +: PW], build_slot[b*SW +: SW]}] = 1'b1;
            end
        end
    end

    // Slot bookkeeping stays consistent
    a_parse_desc_disjoint: assert property (@(posedge clk) disable iff (!rst_n)
        (parse_reg & desc_reg) == '0);
    a_desc_commit_disjoint: assert property (@(posedge clk) disable iff (!rst_n)
        (desc_reg & commit_mask) == '0);

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_port
            logic [PW+SW-1:0] grant_index;
            logic [PW+SW-1:0] write_index;
            logic [PW+SW-1:0] done_index;
            logic [3:0] outstanding;
            logic       granted_prev;
            logic [PW+SW-1:0] granted_index;

            assign grant_index = {p[PW-1:0], alloc_slot[p*SW +: SW]};
            assign write_index = {p[PW-1:0], wr_slot[p*SW +: SW]};
            assign done_index = {p[PW-1:0], done_slot[p*SW +: SW]};

            // The slot is chosen in the request cycle and answered in the next
            a_grant_with_req: assert property (@(posedge clk) disable iff (!rst_n)
                alloc_grant[p] |-> alloc_req[p] && !port_rst[p]);

            // Never allocate a slot that is held, committed or being parsed
            a_grant_free: assert property (@(posedge clk) disable iff (!rst_n)
                alloc_grant[p] |-> !parse_reg[grant_index] && !desc_reg[grant_index] &&
                                   !commit_mask[grant_index] && !hold_mask[grant_index]);
            // The slot count covers every holder, so only a port reset refuses a parser
            a_never_refused: assert property (@(posedge clk) disable iff (!rst_n || overfill)
                alloc_req[p] && !port_rst[p] |-> alloc_grant[p]);

            a_grant_in_store: assert property (@(posedge clk) disable iff (!rst_n)
                alloc_grant[p] |-> alloc_slot[p*SW +: SW] < SLOTS);

            // Never reallocate or overwrite a slot that a queued or in-build Announce names
            a_named_not_granted: assert property (@(posedge clk) disable iff (!rst_n)
                alloc_grant[p] |-> !named[grant_index]);
            a_named_not_written: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                wr_valid[p] |-> !named[write_index]);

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

            // Responses follow granted reads only, and the store offered performs the read
            a_ready_to_store: assert property (@(posedge clk) disable iff (!rst_n || port_rst[p])
                rd_valid[p] && rd_ready[p] |-> store_accept[rd_port[p*PW +: PW]]);
            a_read_not_on_write: assert property (@(posedge clk) disable iff (!rst_n)
                !(store_accept[p] && wbuf_valid[p]));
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
    .NUM_PORTS(NUM_PORTS),
    .SLOTS    (SLOTS)
) u_trace_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_rst   (port_rst_reg),
    .alloc_req  (alloc_req),
    .alloc_grant(alloc_grant_next),
    .alloc_slot (alloc_slot_next),
    .wr_valid   (wr_valid),
    .wr_slot    (wr_slot),
    .wbuf_ready (wbuf_ready),
    .done_valid (done_valid),
    .done_slot  (done_slot),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_port    (rd_port),
    .store_accept(store_accept),
    .wbuf_valid (wbuf_valid),
    .rsp_valid  (rsp_valid),
    .hold_valid (hold_valid),
    .hold_port  (hold_port),
    .hold_slot  (hold_slot),
    .hold_set   (hold_set),
    .post_valid (post_valid),
    .post_port  (post_port),
    .post_slot  (post_slot),
    .parse_reg  (parse_reg),
    .desc_reg   (desc_reg),
    .commit_mask(commit_mask),
    .hold_mask  (hold_mask)
);
