// Timing I/O checker

module atw_io_chk #(
    parameter NUM_PORTS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_PORTS-1:0]  gate_start,
    input logic                  div_req_valid,
    input logic                  div_req_ready,
    input logic [79:0]           div_req_num,
    input logic [47:0]           div_req_den,
    input logic [7:0]            div_req_tag,
    input logic                  fifo_push,
    input logic                  fifo_in_ready
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    // Gate strobes last one cycle
    genvar p;
    generate
        for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
            assert property (gate_start[p] |=> !gate_start[p])
                else $error("atw_io: gate_start[%0d] longer than one cycle", p);
        end
    endgenerate

    // Hold a divide request until it is taken
    assert property ((div_req_valid && !div_req_ready) |=>
                     (div_req_valid && $stable(div_req_num) && $stable(div_req_den) &&
                      $stable(div_req_tag)))
        else $error("atw_io: divide request dropped or changed while waiting");
    assert property (div_req_valid |-> (div_req_den != 48'd0))
        else $error("atw_io: divide by zero requested");

    // Push events only into a FIFO with room
    assert property (fifo_push |-> fifo_in_ready)
        else $error("atw_io: event pushed into a full FIFO");

endmodule

bind atw_io atw_io_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_atw_io_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .gate_start   (gate_start),
    .div_req_valid(div_req_valid),
    .div_req_ready(div_req_ready),
    .div_req_num  (div_req_num),
    .div_req_den  (div_req_den),
    .div_req_tag  (div_req_tag),
    .fifo_push    (fifo_push),
    .fifo_in_ready(fifo_in_ready)
);
