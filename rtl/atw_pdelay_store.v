// Atwater-PTP peer delay results per port

`include "atw_defs.vh"

module atw_pdelay_store #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter REFERENCE_W  = 231
) (
    input wire                              clk,
    input wire                              rst_n,
    input wire [             NUM_PORTS-1:0] port_rst,
    input wire [NUM_PORTS*`ATW_EPOCH_W-1:0] port_epoch,

    input wire [7:0] cfg_nrr_window,
    input wire [7:0] cfg_gate_limit,

    // Current job
    input  wire [PORT_INDEX_W-1:0] job_port,
    input  wire                    job_gate,
    input  wire                    job_reject,
    input  wire                    job_spread_far,
    input  wire [  `ATW_IVL_W-1:0] job_chosen,
    input  wire                    job_ref_step,
    input  wire [  `ATW_WTS_W-1:0] job_t3,
    input  wire [            47:0] job_t3_corr,
    input  wire [   `ATW_TS_W-1:0] job_t4,
    output wire                    job_held,
    output wire                    job_delay_valid,
    output wire [  `ATW_IVL_W-1:0] job_delay,
    output wire [ `ATW_RATE_W-1:0] job_nrr,
    output wire                    job_ref_valid,
    output wire [  `ATW_WTS_W-1:0] job_ref_t3,
    output wire [            47:0] job_ref_t3_corr,
    output wire [   `ATW_TS_W-1:0] job_ref_t4,

    // Reference exchange in the working register
    input  wire [REFERENCE_W-1:0] reference,
    output reg                    reference_load,
    output reg  [REFERENCE_W-1:0] reference_next,

    // Divide queue, operands in the state memory
    input  wire                    divide_written,
    input  wire [PORT_INDEX_W-1:0] divide_written_port,
    output wire                    divide_read,
    output wire [PORT_INDEX_W-1:0] divide_read_port,
    input  wire                    divide_read_grant,
    input  wire                    divide_read_valid,
    input  wire [           127:0] divide_read_data,

    // Shared divider
    output wire                        div_req_valid,
    input  wire                        div_req_ready,
    output wire [    `ATW_DIV_N_W-1:0] div_req_num,
    output wire [    `ATW_DIV_D_W-1:0] div_req_den,
    output wire [`ATW_ARITH_TAG_W-1:0] div_req_tag,
    input  wire                        div_rsp_valid,
    input  wire [    `ATW_DIV_Q_W-1:0] div_rsp_quot,
    input  wire                        div_rsp_ovf,
    input  wire [`ATW_ARITH_TAG_W-1:0] div_rsp_tag,

    // Published results
    output wire [            NUM_PORTS-1:0] delay_valid,
    output wire [            NUM_PORTS-1:0] nrr_valid,
    output wire [ NUM_PORTS*`ATW_IVL_W-1:0] delay_value,
    output wire [NUM_PORTS*`ATW_RATE_W-1:0] nrr_value,
    output wire [          NUM_PORTS*8-1:0] gate_count,
    output wire [            NUM_PORTS-1:0] outlier_inc
);

    localparam NP = NUM_PORTS;
    localparam PW = `ATW_PORT_W;
    localparam EW = `ATW_EPOCH_W;
    localparam TW = `ATW_TS_W;
    localparam WW = `ATW_WTS_W;
    localparam IW = `ATW_IVL_W;
    localparam RW = `ATW_RATE_W;
    localparam CW = 48;

    // Published results and rate reference
    reg  [              NP-1:0] delay_valid_reg;
    reg  [              NP-1:0] delay_valid_next;
    reg  [              NP-1:0] nrr_valid_reg;
    reg  [              NP-1:0] nrr_valid_next;
    reg  [              IW-1:0] delay_reg        [0:NP-1];
    reg  [              IW-1:0] delay_next       [0:NP-1];
    reg  [              RW-1:0] nrr_reg          [0:NP-1];
    reg  [              RW-1:0] nrr_next         [0:NP-1];
    reg  [                 7:0] gate_count_reg   [0:NP-1];
    reg  [                 7:0] gate_count_next  [0:NP-1];
    reg  [              NP-1:0] outlier_reg;
    reg  [              NP-1:0] outlier_next;

    // Divide queue
    reg                         div_valid_reg;
    reg                         div_valid_next;
    reg                         div_busy_reg;
    reg                         div_busy_next;
    reg  [    `ATW_DIV_N_W-1:0] div_num_reg;
    reg  [    `ATW_DIV_N_W-1:0] div_num_next;
    reg  [    `ATW_DIV_D_W-1:0] div_den_reg;
    reg  [    `ATW_DIV_D_W-1:0] div_den_next;
    reg  [`ATW_ARITH_TAG_W-1:0] div_tag_reg;
    reg  [`ATW_ARITH_TAG_W-1:0] div_tag_next;
    reg                         div_stale_reg;
    reg  [              NP-1:0] div_pend_reg;
    reg  [              NP-1:0] div_pend_next;
    reg                         div_fetch_reg;

    wire [    PORT_INDEX_W-1:0] div_pick;
    wire                        div_any;
    reg  [              PW-1:0] div_pick_wide;
    wire [    PORT_INDEX_W-1:0] div_port;
    wire                        div_done;

    // Reference exchange of the job port
    wire [              TW-1:0] ref_t4;
    wire [              WW-1:0] ref_t3;
    wire [              CW-1:0] ref_t3_corr;
    wire [                 7:0] ref_count;
    wire                        ref_held;
    reg                         ref_take;
    reg  [                 7:0] ref_count_next;
    reg                         ref_held_next;

    function automatic [EW-1:0] epoch_of;
        input [PORT_INDEX_W-1:0] index;
        begin
            epoch_of = port_epoch[index*EW+:EW];
        end
    endfunction

    function automatic [7:0] count_up;
        input [7:0] value;
        begin
            count_up = value + {7'd0, ~&value};
        end
    endfunction

    // Pick the lowest queued divide
    atw_pick_lowest #(
        .N      (NP),
        .INDEX_W(PORT_INDEX_W)
    ) u_div_pick (
        .request(div_pend_reg),
        .found  (div_any),
        .index  (div_pick)
    );

    always @(*) begin
        div_pick_wide                   = {PW{1'b0}};
        div_pick_wide[PORT_INDEX_W-1:0] = div_pick;
    end

    assign div_port = div_tag_reg[PORT_INDEX_W-1:0];
    assign div_done = div_busy_reg && div_rsp_valid && (div_rsp_tag == div_tag_reg);

    // Publish and queue the divides
    always @(*) begin : result_next
        integer p;
        reg     here;

        delay_valid_next = delay_valid_reg;
        nrr_valid_next   = nrr_valid_reg;
        outlier_next     = {NP{1'b0}};
        div_pend_next    = div_pend_reg;
        div_valid_next   = div_valid_reg;
        div_busy_next    = div_busy_reg;
        div_num_next     = div_num_reg;
        div_den_next     = div_den_reg;
        div_tag_next     = div_tag_reg;

        // Issue one queued divide at a time, its operands a cycle after the read
        if (div_valid_reg && div_req_ready) begin
            div_valid_next = 1'b0;
        end
        if (divide_read_grant) begin
            div_busy_next = 1'b1;
            div_tag_next  = {1'b1, epoch_of(div_pick), div_pick_wide};
        end
        // Drop a divide whose port was reset since it was queued
        if (div_fetch_reg) begin
            div_valid_next               = divide_read_valid;
            div_busy_next                = divide_read_valid;
            {div_den_next, div_num_next} = divide_read_data;
        end
        if (div_done) begin
            div_busy_next = 1'b0;
        end

        for (p = 0; p < NP; p = p + 1) begin
            here               = (job_port == p[PORT_INDEX_W-1:0]);
            delay_next[p]      = delay_reg[p];
            nrr_next[p]        = nrr_reg[p];
            gate_count_next[p] = gate_count_reg[p];

            if (divide_read_grant && (div_pick == p[PORT_INDEX_W-1:0])) begin
                div_pend_next[p] = 1'b0;
            end

            // Store a returned rate ratio
            if (div_done && (div_port == p[PORT_INDEX_W-1:0]) && (div_tag_reg[PW+:EW] == epoch_of(
                    p[PORT_INDEX_W-1:0]
                )) && !port_rst[p] && !div_stale_reg && !div_rsp_ovf &&
                    ((div_rsp_quot[47:31] == 17'd0) || (&div_rsp_quot[47:31]))) begin
                nrr_next[p]       = div_rsp_quot[RW-1:0];
                nrr_valid_next[p] = 1'b1;
            end

            // Gate the chosen delay
            if (job_gate && here) begin
                if (job_reject && (count_up(gate_count_reg[p]) < cfg_gate_limit)) begin
                    gate_count_next[p] = count_up(gate_count_reg[p]);
                    outlier_next[p]    = 1'b1;
                end else begin
                    // Publish, or re-seed after too many rejections in a row
                    outlier_next[p]     = job_reject || job_spread_far;
                    gate_count_next[p]  = 8'd0;
                    delay_next[p]       = job_chosen;
                    delay_valid_next[p] = 1'b1;
                end
            end

            // Queue the rate divide once its operands are written
            if (divide_written && (divide_written_port == p[PORT_INDEX_W-1:0])) begin
                div_pend_next[p] = 1'b1;
            end

            // Clear a port held in reset
            if (port_rst[p]) begin
                delay_valid_next[p] = 1'b0;
                nrr_valid_next[p]   = 1'b0;
                div_pend_next[p]    = 1'b0;
                delay_next[p]       = {IW{1'b0}};
                nrr_next[p]         = {RW{1'b0}};
                gate_count_next[p]  = 8'd0;
            end
        end
    end

    // Keep the first reference, and move it once the window is full
    assign {ref_held, ref_count, ref_t3_corr, ref_t3, ref_t4} = reference;

    always @(*) begin
        ref_take       = 1'b0;
        ref_held_next  = ref_held;
        ref_count_next = ref_count;

        if (job_gate && !job_held && !job_spread_far && !ref_held) begin
            ref_take       = 1'b1;
            ref_held_next  = 1'b1;
            ref_count_next = 8'd0;
        end

        if (job_ref_step) begin
            ref_count_next = ref_count + 8'd1;
            if (ref_count + 8'd1 >= cfg_nrr_window) begin
                ref_take       = 1'b1;
                ref_count_next = 8'd0;
            end
        end

        reference_load = ref_take || job_ref_step;
        reference_next = ref_take ? {ref_held_next, ref_count_next, job_t3_corr, job_t3, job_t4}
            : {ref_held_next, ref_count_next, ref_t3_corr, ref_t3, ref_t4};
    end

    // Control registers
    always @(posedge clk) begin : control_registers
        integer p;

        if (!rst_n) begin
            delay_valid_reg <= {NP{1'b0}};
            nrr_valid_reg   <= {NP{1'b0}};
            outlier_reg     <= {NP{1'b0}};
            div_valid_reg   <= 1'b0;
            div_busy_reg    <= 1'b0;
            div_pend_reg    <= {NP{1'b0}};
            div_fetch_reg   <= 1'b0;
            div_stale_reg   <= 1'b0;
            for (p = 0; p < NP; p = p + 1) begin
                delay_reg[p]      <= {IW{1'b0}};
                nrr_reg[p]        <= {RW{1'b0}};
                gate_count_reg[p] <= 8'd0;
            end
        end else begin
            delay_valid_reg <= delay_valid_next;
            nrr_valid_reg   <= nrr_valid_next;
            outlier_reg     <= outlier_next;
            div_valid_reg   <= div_valid_next;
            div_busy_reg    <= div_busy_next;
            div_pend_reg    <= div_pend_next;
            div_fetch_reg   <= divide_read_grant;

            // Keep a reset of the divide's port until the quotient returns, because
            // the divider wait outlasts sixteen reset pulses and the epoch would match again
            div_stale_reg   <= !divide_read_grant && (div_stale_reg || port_rst[div_port]);
            for (p = 0; p < NP; p = p + 1) begin
                delay_reg[p]      <= delay_next[p];
                nrr_reg[p]        <= nrr_next[p];
                gate_count_reg[p] <= gate_count_next[p];
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        div_num_reg <= div_num_next;
        div_den_reg <= div_den_next;
        div_tag_reg <= div_tag_next;
    end

    // Read the state of the job port
    assign job_held        = job_reject && (count_up(gate_count_reg[job_port]) < cfg_gate_limit);
    assign job_delay_valid = delay_valid_reg[job_port];
    assign job_delay       = delay_reg[job_port];
    assign job_nrr         = nrr_valid_reg[job_port] ? nrr_reg[job_port] : {RW{1'b0}};
    assign job_ref_valid   = ref_held;
    assign job_ref_t3      = ref_t3;
    assign job_ref_t3_corr = ref_t3_corr;
    assign job_ref_t4      = ref_t4;

    // Drive the outputs
    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_out
            assign delay_value[g*IW+:IW] = delay_reg[g];
            assign nrr_value[g*RW+:RW]   = nrr_valid_reg[g] ? nrr_reg[g] : {RW{1'b0}};
            assign gate_count[g*8+:8]    = gate_count_reg[g];
        end
    endgenerate

    assign delay_valid      = delay_valid_reg;
    assign nrr_valid        = nrr_valid_reg;
    assign outlier_inc      = outlier_reg;
    assign divide_read      = !div_busy_reg && div_any;
    assign divide_read_port = div_pick;
    assign div_req_valid    = div_valid_reg;
    assign div_req_num      = div_num_reg;
    assign div_req_den      = div_den_reg;
    assign div_req_tag      = div_tag_reg;

endmodule
