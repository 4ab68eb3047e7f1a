// Peer delay engine checker

`include "atw_defs.vh"

module atw_pdelay_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [NUM_PORTS-1:0]                  port_rst,
    input logic                                  cfg_enable,
    input logic [NUM_PORTS-1:0]                  desc_valid,
    input logic [NUM_PORTS-1:0]                  desc_grant,
    input logic [NUM_PORTS-1:0]                  rec_valid,
    input logic [NUM_PORTS-1:0]                  rec_ready,
    input logic [NUM_PORTS-1:0]                  resp_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]     resp_data,
    input logic [NUM_PORTS-1:0]                  resp_ready,
    input logic [NUM_PORTS-1:0]                  rfu_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]     rfu_data,
    input logic [NUM_PORTS-1:0]                  rfu_ready,
    input logic [NUM_PORTS-1:0]                  req_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0]     req_data,
    input logic [NUM_PORTS-1:0]                  req_ready,
    input logic                                  mul_req_valid,
    input logic                                  mul_req_ready,
    input logic [`ATW_MUL_A_W-1:0]               mul_req_a,
    input logic [`ATW_MUL_B_W-1:0]               mul_req_b,
    input logic [`ATW_ARITH_TAG_W-1:0]           mul_req_tag,
    input logic                                  mul_rsp_valid,
    input logic [`ATW_ARITH_TAG_W-1:0]           mul_rsp_tag,
    input logic                                  div_req_valid,
    input logic                                  div_req_ready,
    input logic [`ATW_DIV_N_W-1:0]               div_req_num,
    input logic [`ATW_DIV_D_W-1:0]               div_req_den,
    input logic [`ATW_ARITH_TAG_W-1:0]           div_req_tag,
    input logic                                  div_rsp_valid,
    input logic [`ATW_ARITH_TAG_W-1:0]           div_rsp_tag
);

    localparam QW = `ATW_TXREQ_W;
    localparam NUM_TAGS = 1 << `ATW_ARITH_TAG_W;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Pops only of valid items
    assert property ((desc_grant & ~desc_valid) == '0)
        else $error("atw_pdelay: descriptor granted while not valid");
    assert property ($onehot0(rec_ready))
        else $error("atw_pdelay: record pop offered to more than one port");
    // Records get one turn of the three classes per port, and a turn lasts
    // up to 27 cycles when it holds a descriptor read. A record is offered
    // one cycle after the landing buffer makes room.
    localparam REC_WAIT_MAX = 27 * NUM_PORTS + 1;

    logic [7:0] rec_wait [NUM_PORTS];

    always_ff @(posedge clk) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
            if (!rst_n || !rec_valid[i] || rec_ready[i]) begin
                rec_wait[i] <= '0;
            end else if (rec_wait[i] != 8'hFF) begin
                rec_wait[i] <= rec_wait[i] + 8'd1;
            end
        end
    end

    genvar w;
    generate
        for (w = 0; w < NUM_PORTS; w = w + 1) begin : g_rec_wait
            assert property (rec_wait[w] <= REC_WAIT_MAX)
                else $error("atw_pdelay: record on port %0d waited more than %0d cycles", w, REC_WAIT_MAX);
        end
    endgenerate

    assert property ($onehot0(desc_grant))
        else $error("atw_pdelay: more than one descriptor granted in a cycle");

    // Compare the TX requests with their last values outside the properties.
    // A property that names a request bus copies all of it at every sampling
    // point, and Verilator folds plain flags back into the bus unless they
    // are public.
    logic [NUM_PORTS*QW-1:0] req_data_prev;
    logic [NUM_PORTS*QW-1:0] resp_data_prev;
    logic [NUM_PORTS*QW-1:0] rfu_data_prev;
    logic [NUM_PORTS-1:0]    req_same  /*verilator public_flat_rd*/;
    logic [NUM_PORTS-1:0]    resp_same /*verilator public_flat_rd*/;
    logic [NUM_PORTS-1:0]    rfu_same  /*verilator public_flat_rd*/;

    always_ff @(posedge clk) begin
        req_data_prev  <= req_data;
        resp_data_prev <= resp_data;
        rfu_data_prev  <= rfu_data;
    end

    always_comb begin
        for (int i = 0; i < NUM_PORTS; i++) begin
            req_same[i]  = req_data[i*QW+:QW] == req_data_prev[i*QW+:QW];
            resp_same[i] = resp_data[i*QW+:QW] == resp_data_prev[i*QW+:QW];
            rfu_same[i]  = rfu_data[i*QW+:QW] == rfu_data_prev[i*QW+:QW];
        end
    end

    // TX requests hold until taken, a port reset withdraws them, and clearing
    // ENABLE withdraws a Pdelay_Req
    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            assert property ((req_valid[p] && !req_ready[p] && !port_rst[p])
                             |=> port_rst[p] || !cfg_enable || (req_valid[p] && req_same[p]))
                else $error("atw_pdelay: Pdelay_Req request on port %0d changed before ready", p);
            assert property (!cfg_enable |-> !req_valid[p])
                else $error("atw_pdelay: Pdelay_Req request on port %0d while ENABLE is clear", p);
            assert property ((resp_valid[p] && !resp_ready[p] && !port_rst[p])
                             |=> port_rst[p] || (resp_valid[p] && resp_same[p]))
                else $error("atw_pdelay: Pdelay_Resp request on port %0d changed before ready", p);
            assert property ((rfu_valid[p] && !rfu_ready[p] && !port_rst[p])
                             |=> port_rst[p] || (rfu_valid[p] && rfu_same[p]))
                else $error("atw_pdelay: Pdelay_Resp_Follow_Up request on port %0d changed before ready", p);
        end
    endgenerate

    // Arithmetic requests hold until taken
    assert property ((mul_req_valid && !mul_req_ready)
                     |=> mul_req_valid && $stable(mul_req_a) && $stable(mul_req_b) && $stable(mul_req_tag))
        else $error("atw_pdelay: multiply request changed before ready");
    assert property ((div_req_valid && !div_req_ready)
                     |=> div_req_valid && $stable(div_req_num) && $stable(div_req_den) && $stable(div_req_tag))
        else $error("atw_pdelay: divide request changed before ready");

    // Track outstanding arithmetic per tag
    logic [NUM_TAGS-1:0] mul_open;
    logic [NUM_TAGS-1:0] div_open;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            mul_open <= '0;
            div_open <= '0;
        end else begin
            if (mul_rsp_valid) mul_open[mul_rsp_tag] <= 1'b0;
            if (mul_req_valid && mul_req_ready) mul_open[mul_req_tag] <= 1'b1;
            if (div_rsp_valid) div_open[div_rsp_tag] <= 1'b0;
            if (div_req_valid && div_req_ready) div_open[div_req_tag] <= 1'b1;
        end
    end

    // Look up the requested tags outside the properties, which then sample
    // two public flags and not both tag vectors
    logic mul_tag_open /*verilator public_flat_rd*/;
    logic div_tag_open /*verilator public_flat_rd*/;

    assign mul_tag_open = mul_open[mul_req_tag];
    assign div_tag_open = div_open[div_req_tag];

    assert property ((mul_req_valid && mul_req_ready) |-> !mul_tag_open)
        else $error("atw_pdelay: second multiply issued on tag %h", mul_req_tag);
    assert property ((div_req_valid && div_req_ready) |-> !div_tag_open)
        else $error("atw_pdelay: second divide issued on tag %h", div_req_tag);

endmodule

bind atw_pdelay atw_pdelay_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_atw_pdelay_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_rst     (port_rst_reg),
    .cfg_enable   (cfg_enable),
    .desc_valid   (desc_valid),
    .desc_grant   (desc_grant),
    .rec_valid    (rec_valid),
    .rec_ready    (rec_ready),
    .resp_valid   (resp_valid),
    .resp_data    (resp_data),
    .resp_ready   (resp_ready),
    .rfu_valid    (rfu_valid),
    .rfu_data     (rfu_data),
    .rfu_ready    (rfu_ready),
    .req_valid    (req_valid),
    .req_data     (req_data),
    .req_ready    (req_ready),
    .mul_req_valid(mul_req_valid),
    .mul_req_ready(mul_req_ready),
    .mul_req_a    (mul_req_a),
    .mul_req_b    (mul_req_b),
    .mul_req_tag  (mul_req_tag),
    .mul_rsp_valid(mul_rsp_valid),
    .mul_rsp_tag  (mul_rsp_tag),
    .div_req_valid(div_req_valid),
    .div_req_ready(div_req_ready),
    .div_req_num  (div_req_num),
    .div_req_den  (div_req_den),
    .div_req_tag  (div_req_tag),
    .div_rsp_valid(div_rsp_valid),
    .div_rsp_tag  (div_rsp_tag)
);

// Peer delay initiator checker

module atw_pdelay_init_chk #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NUM_PORTS-1:0]    timer_due,
    input logic                    timer_take,
    input logic [PORT_INDEX_W-1:0] timer_port,
    input logic [NUM_PORTS-1:0]    done_pend,
    input logic                    done_take,
    input logic [PORT_INDEX_W-1:0] done_take_port,
    input logic [NUM_PORTS-1:0]    rec_hit
);

    // Timers get one turn of the three classes per port, and a turn lasts
    // up to 27 cycles when it holds a descriptor read
    localparam TIMER_WAIT_MAX = 27 * NUM_PORTS;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Look up the taken port in a public net, so the property does not
    // sample the encoder table that Verilator would fold in
    logic done_waiting /*verilator public_flat_rd*/;

    assign done_waiting = done_pend[done_take_port];

    // The calculator takes only a waiting exchange
    assert property (done_take |-> done_waiting)
        else $error("atw_pdelay_init: exchange taken on port %0d while none waits", done_take_port);

    // A record belongs to one port at most
    assert property ($onehot0(rec_hit))
        else $error("atw_pdelay_init: record matched on more than one port");

    // Count the cycles a due timer waits for its turn
    logic [7:0] timer_wait[NUM_PORTS];

    always_ff @(posedge clk) begin
        for (int i = 0; i < NUM_PORTS; i++) begin
            if (!rst_n || !timer_due[i] || (timer_take && timer_port == i)) begin
                timer_wait[i] <= '0;
            end else if (timer_wait[i] != 8'hFF) begin
                timer_wait[i] <= timer_wait[i] + 8'd1;
            end
        end
    end

    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            assert property (timer_wait[p] <= TIMER_WAIT_MAX)
                else $error("atw_pdelay_init: timer of port %0d waited more than %0d cycles", p,
                            TIMER_WAIT_MAX);
        end
    endgenerate

endmodule

bind atw_pdelay_init atw_pdelay_init_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .PORT_INDEX_W(PORT_INDEX_W)
) u_atw_pdelay_init_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .timer_due     (timer_due),
    .timer_take    (timer_take),
    .timer_port    (timer_port),
    .done_pend     (done_pend),
    .done_take     (done_take),
    .done_take_port(done_take_port),
    .rec_hit       (rec_hit)
);

// Peer delay responder checker

module atw_pdelay_resp_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_PORTS-1:0]              m_resp_valid,
    input logic [NUM_PORTS*`ATW_TXREQ_W-1:0] m_resp_data,
    input logic                              body_load,
    input logic                              body_one_step,
    input logic [63:0]                       body_corr
);

    localparam QW = `ATW_TXREQ_W;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            // A one-step Pdelay_Resp is sent with twoStepFlag clear and no correction
            logic [QW-1:0] resp_request;
            logic [15:0]   resp_flags;

            // Take the two bits out of the request, which the property would
            // otherwise copy whole at every sampling point
            logic resp_one_step /*verilator public_flat_rd*/;
            logic resp_two_step /*verilator public_flat_rd*/;

            assign resp_request  = m_resp_data[p*QW+:QW];
            assign resp_flags    = resp_request[`ATW_Q_FLAGS];
            assign resp_one_step = resp_request[`ATW_Q_ONE_STEP];
            assign resp_two_step = resp_flags[`ATW_FLAG_TWO_STEP];

            assert property (m_resp_valid[p] && resp_one_step |-> !resp_two_step)
                else $error("atw_pdelay_resp: one-step Pdelay_Resp on port %0d has twoStepFlag set", p);
        end
    endgenerate

    // Combine the body inputs in public nets, so the property does not sample
    // the encoder table that Verilator would fold in
    logic one_step_load /*verilator public_flat_rd*/;
    logic corr_zero     /*verilator public_flat_rd*/;

    assign one_step_load = body_load && body_one_step;
    assign corr_zero     = body_corr == 64'd0;

    // A one-step Pdelay_Resp is written with no correction
    assert property (one_step_load |-> corr_zero)
        else $error("atw_pdelay_resp: one-step Pdelay_Resp body with correctionField set");

endmodule

bind atw_pdelay_resp atw_pdelay_resp_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_atw_pdelay_resp_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_resp_valid(m_resp_valid),
    .m_resp_data (m_resp_data),
    .body_load   (resp_load),
    .body_one_step(rsp_one_step_reg[body_port]),
    .body_corr   (body_corr)
);

// Peer delay result store checker

module atw_pdelay_store_chk (
    input logic clk,
    input logic rst_n,
    input logic job_gate,
    input logic job_ref_step,
    input logic div_req_valid,
    input logic div_busy_reg
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // The calculator drives one step of a job at a time
    assert property ($onehot0({job_gate, job_ref_step}))
        else $error("atw_pdelay_store: more than one job step in a cycle");

    // A divide request is only offered while its divide is open
    assert property (div_req_valid |-> div_busy_reg)
        else $error("atw_pdelay_store: divide request without an open divide");

endmodule

bind atw_pdelay_store atw_pdelay_store_chk u_atw_pdelay_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_gate     (job_gate),
    .job_ref_step (job_ref_step),
    .div_req_valid(div_req_valid),
    .div_busy_reg (div_busy_reg)
);

// Peer delay window selector checker

module atw_pdelay_select_chk (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic sel_valid
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // The choice follows every push exactly two cycles later
    assert property (push_valid |-> ##2 sel_valid)
        else $error("atw_pdelay_select: no choice two cycles after a push");
    assert property (sel_valid |-> $past(push_valid, 2))
        else $error("atw_pdelay_select: choice without a push");

endmodule

bind atw_pdelay_select atw_pdelay_select_chk u_atw_pdelay_select_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .sel_valid (sel_valid)
);

// Peer delay record checker

module atw_pdelay_mem_chk #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = 2,
    parameter RESULT_WORDS = 3,
    parameter WINDOW_WORDS = 2,
    parameter INDEX_W      = 3,
    parameter DW           = 256
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_PORTS-1:0]              port_rst,
    input logic [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,
    input logic                              select_write,
    input logic                              exchange_write,
    input logic [4*NUM_PORTS-1:0]            exchange_valid,
    input logic                              body_read_grant,
    input logic [PORT_INDEX_W-1:0]           body_read_port,
    input logic                              divide_load,
    input logic                              divide_read_grant,
    input logic [PORT_INDEX_W-1:0]           divide_read_port,
    input logic [NUM_PORTS-1:0]              divide_valid_reg,
    input logic                              job_start,
    input logic [PORT_INDEX_W-1:0]           job_start_port,
    input logic                              job_end,
    input logic                              mem_ready,
    input logic                              window_load,
    input logic                              reference_load,
    input logic                              exchange_return,
    input logic [1:0]                        exchange_return_index,
    input logic [DW-1:0]                     exchange_data,
    input logic [NUM_PORTS-1:0]              window_valid_reg,
    input logic [NUM_PORTS-1:0]              reference_valid_reg,
    input logic [RESULT_WORDS*DW-1:0]        work_reg,
    input logic [PORT_INDEX_W-1:0]           port_reg,
    input logic                              held_reg,
    input logic                              load_reg,
    input logic                              return_reg,
    input logic [INDEX_W-1:0]                return_index_reg,
    input logic                              drain_reg,
    input logic                              ram_en,
    input logic                              ram_we,
    input logic [PORT_INDEX_W+INDEX_W-1:0]   ram_addr,
    input logic [DW-1:0]                     ram_wdata,
    input logic [DW-1:0]                     ram_rdata
);

    localparam EW = `ATW_EPOCH_W;
    localparam RW = RESULT_WORDS * DW;
    localparam WINDOW_BITS = WINDOW_WORDS * DW;
    localparam DEPTH = NUM_PORTS << INDEX_W;

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Follow the job: its port, the epoch it read and any clear since
    logic [PORT_INDEX_W-1:0] job_port;
    logic [EW-1:0]           job_epoch;
    logic                    job_reset_seen;
    logic                    job_select_seen;
    logic                    job_ok;
    logic                    window_ok;
    logic [NUM_PORTS-1:0]    window_model;
    logic [NUM_PORTS-1:0]    reference_model;

    assign job_ok = (job_epoch == port_epoch[job_port*EW+:EW]) && !job_reset_seen && !port_rst[job_port];
    assign window_ok = job_ok && !job_select_seen && !select_write;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            job_port        <= '0;
            job_epoch       <= '0;
            job_reset_seen  <= 1'b0;
            job_select_seen <= 1'b0;
            window_model    <= '0;
            reference_model <= '0;
        end else begin
            if (job_start) begin
                job_port        <= job_start_port;
                job_epoch       <= port_epoch[job_start_port*EW+:EW];
                job_reset_seen  <= port_rst[job_start_port];
                job_select_seen <= select_write;
            end else begin
                job_reset_seen  <= job_reset_seen || port_rst[job_port];
                job_select_seen <= (job_select_seen && !window_load) || select_write;
            end
            for (int p = 0; p < NUM_PORTS; p++) begin
                if (port_rst[p]) begin
                    window_model[p]    <= 1'b0;
                    reference_model[p] <= 1'b0;
                end else begin
                    if (job_end && (job_port == p) && job_ok) begin
                        reference_model[p] <= 1'b1;
                    end
                    if (select_write) begin
                        window_model[p] <= 1'b0;
                    end else if (job_end && (job_port == p) && window_ok) begin
                        window_model[p] <= 1'b1;
                    end
                end
            end
        end
    end

    // A write-back sets a valid bit only with the epoch it read still current
    // and no reset of its port since, and every clear wins
    logic window_same    /*verilator public_flat_rd*/;
    logic reference_same /*verilator public_flat_rd*/;

    assign window_same    = window_valid_reg == window_model;
    assign reference_same = reference_valid_reg == reference_model;

    assert property (window_same)
        else $error("atw_pdelay_mem: window valid bits %b, expected %b", window_valid_reg, window_model);
    assert property (reference_same)
        else $error("atw_pdelay_mem: reference valid bits %b, expected %b", reference_valid_reg,
                    reference_model);

    // The record is in the working register before the job changes it or ends
    assert property ((window_load || reference_load || job_end) |-> mem_ready)
        else $error("atw_pdelay_mem: record changed or written back before it was read");

    // The initiator's exchange writes win the memory port
    assert property ((exchange_write) |-> (ram_en && ram_we))
        else $error("atw_pdelay_mem: exchange word not written in its cycle");

    // Keep the last value of the working register and of each written word
    logic [RW-1:0] work_prev;
    logic [DW-1:0] shadow      [DEPTH];
    logic [DEPTH-1:0] shadow_known;
    logic [PORT_INDEX_W+INDEX_W-1:0] read_addr;

    always_ff @(posedge clk) begin
        work_prev <= work_reg;
        if (ram_en && !ram_we) begin
            read_addr <= ram_addr;
        end
        if (ram_en && ram_we) begin
            shadow[ram_addr]       <= ram_wdata;
            shadow_known[ram_addr] <= 1'b1;
        end
        if (!rst_n) begin
            shadow_known <= '0;
        end
    end

    // A read with the valid bit clear gives the reset value, and one with it
    // set gives what the last write of the word wrote
    logic              return_valid   /*verilator public_flat_rd*/;
    logic              return_matches /*verilator public_flat_rd*/;
    logic              return_result  /*verilator public_flat_rd*/;
    logic              loaded_zero    /*verilator public_flat_rd*/;
    logic              exchange_zero  /*verilator public_flat_rd*/;
    logic [INDEX_W-1:0] loaded_index;

    always_comb begin
        if (return_index_reg < WINDOW_WORDS) begin
            return_valid = window_model[port_reg];
        end else if (return_index_reg < RESULT_WORDS) begin
            return_valid = reference_model[port_reg];
        end else begin
            return_valid = exchange_valid[port_reg*4+(return_index_reg-RESULT_WORDS-1)];
        end
    end

    assign return_result  = return_reg && (return_index_reg < RESULT_WORDS);
    assign return_matches = !shadow_known[read_addr] || (ram_rdata == shadow[read_addr]);
    assign exchange_zero  = exchange_data == '0;

    always_ff @(posedge clk) begin
        loaded_index <= return_index_reg;
    end

    assign loaded_zero = work_reg[loaded_index*DW+:DW] == '0;

    assert property ((return_result && !return_valid) |=> loaded_zero)
        else $error("atw_pdelay_mem: read of an invalid result record did not give the reset value");
    assert property ((exchange_return && !return_valid) |-> exchange_zero)
        else $error("atw_pdelay_mem: read of an invalid exchange word did not give the reset value");
    assert property ((return_reg && return_valid) |-> return_matches)
        else $error("atw_pdelay_mem: record word read back differs from its last write");

    // The same holds for the Follow_Up word that the responder reads
    logic body_return;
    logic body_valid     /*verilator public_flat_rd*/;
    logic body_checked   /*verilator public_flat_rd*/;
    logic [PORT_INDEX_W-1:0] body_port;

    always_ff @(posedge clk) begin
        body_return <= rst_n && body_read_grant;
        body_port   <= body_read_port;
    end

    assign body_valid   = exchange_valid[body_port*4+3];
    assign body_checked = body_return && body_valid;

    assert property (body_checked |-> return_matches)
        else $error("atw_pdelay_mem: Follow_Up word read back differs from its last write");

    // And for the divide operands, which are queued in the job's last cycle
    logic divide_return;
    logic divide_checked /*verilator public_flat_rd*/;
    logic [PORT_INDEX_W-1:0] divide_port;

    always_ff @(posedge clk) begin
        divide_return <= rst_n && divide_read_grant;
        divide_port   <= divide_read_port;
    end

    assign divide_checked = divide_return && divide_valid_reg[divide_port];

    assert property (divide_checked |-> return_matches)
        else $error("atw_pdelay_mem: divide operands read back differ from their write");
    assert property (divide_load |-> job_end)
        else $error("atw_pdelay_mem: divide queued outside the last cycle of a job");

    // A job on the record in the working register reads only the exchange
    // words and keeps the register, or takes the reset value of each part
    // whose valid bit is clear
    logic bypass_start     /*verilator public_flat_rd*/;
    logic bypass_window    /*verilator public_flat_rd*/;
    logic bypass_reference /*verilator public_flat_rd*/;
    logic window_kept      /*verilator public_flat_rd*/;
    logic reference_kept   /*verilator public_flat_rd*/;
    logic window_zero      /*verilator public_flat_rd*/;
    logic reference_zero   /*verilator public_flat_rd*/;
    logic result_read      /*verilator public_flat_rd*/;
    logic bypass_open;

    assign bypass_start     = job_start && held_reg && (job_start_port == port_reg);
    assign bypass_window    = window_model[job_start_port];
    assign bypass_reference = reference_model[job_start_port];
    assign window_kept      = work_reg[WINDOW_BITS-1:0] == work_prev[WINDOW_BITS-1:0];
    assign reference_kept   = work_reg[RW-1:WINDOW_BITS] == work_prev[RW-1:WINDOW_BITS];
    assign window_zero      = work_reg[WINDOW_BITS-1:0] == '0;
    assign reference_zero   = work_reg[RW-1:WINDOW_BITS] == '0;
    assign result_read      = return_result && bypass_open;

    always_ff @(posedge clk) begin
        if (!rst_n || job_end) begin
            bypass_open <= 1'b0;
        end else if (job_start) begin
            bypass_open <= bypass_start;
        end
    end

    assert property (!result_read)
        else $error("atw_pdelay_mem: result record read for the record in the working register");
    assert property ((bypass_start && bypass_window) |=> window_kept)
        else $error("atw_pdelay_mem: bypass changed a valid window");
    assert property ((bypass_start && bypass_reference) |=> reference_kept)
        else $error("atw_pdelay_mem: bypass changed a valid reference");
    assert property ((bypass_start && !bypass_window) |=> window_zero)
        else $error("atw_pdelay_mem: bypass of an invalid window did not give the reset value");
    assert property ((bypass_start && !bypass_reference) |=> reference_zero)
        else $error("atw_pdelay_mem: bypass of an invalid reference did not give the reset value");

endmodule

bind atw_pdelay_mem atw_pdelay_mem_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .PORT_INDEX_W(PORT_INDEX_W),
    .RESULT_WORDS(RESULT_WORDS),
    .WINDOW_WORDS(WINDOW_WORDS),
    .INDEX_W     (INDEX_W),
    .DW          (DW)
) u_atw_pdelay_mem_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .port_rst             (port_rst),
    .port_epoch           (port_epoch),
    .select_write         (select_write),
    .exchange_write       (exchange_write),
    .exchange_valid       (exchange_valid),
    .body_read_grant      (body_read_grant),
    .body_read_port       (body_read_port),
    .divide_load          (divide_load),
    .divide_read_grant    (divide_read_grant),
    .divide_read_port     (divide_read_port),
    .divide_valid_reg     (divide_valid_reg),
    .job_start            (job_start),
    .job_start_port       (job_start_port),
    .job_end              (job_end),
    .mem_ready            (mem_ready),
    .window_load          (window_load),
    .reference_load       (reference_load),
    .exchange_return      (exchange_return),
    .exchange_return_index(exchange_return_index),
    .exchange_data        (exchange_data),
    .window_valid_reg     (window_valid_reg),
    .reference_valid_reg  (reference_valid_reg),
    .work_reg           (work_reg),
    .port_reg             (port_reg),
    .held_reg             (held_reg),
    .load_reg             (load_reg),
    .return_reg           (return_reg),
    .return_index_reg     (return_index_reg),
    .drain_reg            (drain_reg),
    .ram_en               (ram_en),
    .ram_we               (ram_we),
    .ram_addr             (ram_addr),
    .ram_wdata            (ram_wdata),
    .ram_rdata            (ram_rdata)
);
