// Atwater-PTP peer delay results per port

`include "atw_defs.vh"

module atw_pdelay_store #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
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
    input  wire                    job_div,
    input  wire [`ATW_DIV_N_W-1:0] job_div_num,
    input  wire [`ATW_DIV_D_W-1:0] job_div_den,
    output wire                    job_held,
    output wire                    job_delay_valid,
    output wire [  `ATW_IVL_W-1:0] job_delay,
    output wire [ `ATW_RATE_W-1:0] job_nrr,
    output wire                    job_ref_valid,
    output wire [  `ATW_WTS_W-1:0] job_ref_t3,
    output wire [            47:0] job_ref_t3_corr,
    output wire [   `ATW_TS_W-1:0] job_ref_t4,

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
    reg  [              NP-1:0] ref_valid_reg;
    reg  [              NP-1:0] ref_valid_next;
    reg  [                 7:0] ref_count_reg    [0:NP-1];
    reg  [                 7:0] ref_count_next   [0:NP-1];
    reg  [              WW-1:0] ref_t3_reg       [0:NP-1];
    reg  [              WW-1:0] ref_t3_next      [0:NP-1];
    reg  [              CW-1:0] ref_t3_corr_reg  [0:NP-1];
    reg  [              CW-1:0] ref_t3_corr_next [0:NP-1];
    reg  [              TW-1:0] ref_t4_reg       [0:NP-1];
    reg  [              TW-1:0] ref_t4_next      [0:NP-1];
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
    reg  [              NP-1:0] div_pend_reg;
    reg  [              NP-1:0] div_pend_next;
    reg  [    `ATW_DIV_N_W-1:0] div_pend_num_reg [0:NP-1];
    reg  [    `ATW_DIV_N_W-1:0] div_pend_num_next[0:NP-1];
    reg  [    `ATW_DIV_D_W-1:0] div_pend_den_reg [0:NP-1];
    reg  [    `ATW_DIV_D_W-1:0] div_pend_den_next[0:NP-1];

    wire [    PORT_INDEX_W-1:0] div_pick;
    wire                        div_any;
    reg  [              PW-1:0] div_pick_wide;
    wire [    PORT_INDEX_W-1:0] div_port;
    wire                        div_done;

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

    // Publish, keep the rate reference and queue the divides
    always @(*) begin : result_next
        integer p;
        reg     here;

        delay_valid_next = delay_valid_reg;
        nrr_valid_next   = nrr_valid_reg;
        ref_valid_next   = ref_valid_reg;
        outlier_next     = {NP{1'b0}};
        div_pend_next    = div_pend_reg;
        div_valid_next   = div_valid_reg;
        div_busy_next    = div_busy_reg;
        div_num_next     = div_num_reg;
        div_den_next     = div_den_reg;
        div_tag_next     = div_tag_reg;

        // Issue one queued divide at a time
        if (div_valid_reg && div_req_ready) begin
            div_valid_next = 1'b0;
        end
        if (!div_busy_reg && div_any) begin
            div_valid_next = 1'b1;
            div_busy_next  = 1'b1;
            div_num_next   = div_pend_num_reg[div_pick];
            div_den_next   = div_pend_den_reg[div_pick];
            div_tag_next   = {1'b1, epoch_of(div_pick), div_pick_wide};
        end
        if (div_done) begin
            div_busy_next = 1'b0;
        end

        for (p = 0; p < NP; p = p + 1) begin
            here                 = (job_port == p[PORT_INDEX_W-1:0]);
            delay_next[p]        = delay_reg[p];
            nrr_next[p]          = nrr_reg[p];
            gate_count_next[p]   = gate_count_reg[p];
            ref_count_next[p]    = ref_count_reg[p];
            ref_t3_next[p]       = ref_t3_reg[p];
            ref_t3_corr_next[p]  = ref_t3_corr_reg[p];
            ref_t4_next[p]       = ref_t4_reg[p];
            div_pend_num_next[p] = div_pend_num_reg[p];
            div_pend_den_next[p] = div_pend_den_reg[p];

            if (!div_busy_reg && div_any && (div_pick == p[PORT_INDEX_W-1:0])) begin
                div_pend_next[p] = 1'b0;
            end

            // Store a returned rate ratio
            if (div_done && (div_port == p[PORT_INDEX_W-1:0]) && (div_tag_reg[PW+:EW] == epoch_of(
                    p[PORT_INDEX_W-1:0]
                )) && !port_rst[p] && !div_rsp_ovf &&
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
                    if (!job_spread_far && !ref_valid_reg[p]) begin
                        ref_valid_next[p]   = 1'b1;
                        ref_count_next[p]   = 8'd0;
                        ref_t3_next[p]      = job_t3;
                        ref_t3_corr_next[p] = job_t3_corr;
                        ref_t4_next[p]      = job_t4;
                    end
                end
            end

            // Move the reference once the window is full
            if (job_ref_step && here) begin
                ref_count_next[p] = ref_count_reg[p] + 8'd1;
                if (ref_count_reg[p] + 8'd1 >= cfg_nrr_window) begin
                    ref_count_next[p]   = 8'd0;
                    ref_t3_next[p]      = job_t3;
                    ref_t3_corr_next[p] = job_t3_corr;
                    ref_t4_next[p]      = job_t4;
                end
            end

            // Queue the rate divide
            if (job_div && here) begin
                div_pend_next[p]     = 1'b1;
                div_pend_num_next[p] = job_div_num;
                div_pend_den_next[p] = job_div_den;
            end

            // Clear a port held in reset
            if (port_rst[p]) begin
                delay_valid_next[p] = 1'b0;
                nrr_valid_next[p]   = 1'b0;
                ref_valid_next[p]   = 1'b0;
                div_pend_next[p]    = 1'b0;
                delay_next[p]       = {IW{1'b0}};
                nrr_next[p]         = {RW{1'b0}};
                gate_count_next[p]  = 8'd0;
                ref_count_next[p]   = 8'd0;
            end
        end
    end

    // Control registers
    always @(posedge clk) begin : control_registers
        integer p;

        if (!rst_n) begin
            delay_valid_reg <= {NP{1'b0}};
            nrr_valid_reg   <= {NP{1'b0}};
            ref_valid_reg   <= {NP{1'b0}};
            outlier_reg     <= {NP{1'b0}};
            div_valid_reg   <= 1'b0;
            div_busy_reg    <= 1'b0;
            div_pend_reg    <= {NP{1'b0}};
            for (p = 0; p < NP; p = p + 1) begin
                delay_reg[p]      <= {IW{1'b0}};
                nrr_reg[p]        <= {RW{1'b0}};
                gate_count_reg[p] <= 8'd0;
                ref_count_reg[p]  <= 8'd0;
            end
        end else begin
            delay_valid_reg <= delay_valid_next;
            nrr_valid_reg   <= nrr_valid_next;
            ref_valid_reg   <= ref_valid_next;
            outlier_reg     <= outlier_next;
            div_valid_reg   <= div_valid_next;
            div_busy_reg    <= div_busy_next;
            div_pend_reg    <= div_pend_next;
            for (p = 0; p < NP; p = p + 1) begin
                delay_reg[p]      <= delay_next[p];
                nrr_reg[p]        <= nrr_next[p];
                gate_count_reg[p] <= gate_count_next[p];
                ref_count_reg[p]  <= ref_count_next[p];
            end
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        integer p;

        div_num_reg <= div_num_next;
        div_den_reg <= div_den_next;
        div_tag_reg <= div_tag_next;
        for (p = 0; p < NP; p = p + 1) begin
            ref_t3_reg[p]       <= ref_t3_next[p];
            ref_t3_corr_reg[p]  <= ref_t3_corr_next[p];
            ref_t4_reg[p]       <= ref_t4_next[p];
            div_pend_num_reg[p] <= div_pend_num_next[p];
            div_pend_den_reg[p] <= div_pend_den_next[p];
        end
    end

    // Read the state of the job port
    assign job_held        = job_reject && (count_up(gate_count_reg[job_port]) < cfg_gate_limit);
    assign job_delay_valid = delay_valid_reg[job_port];
    assign job_delay       = delay_reg[job_port];
    assign job_nrr         = nrr_valid_reg[job_port] ? nrr_reg[job_port] : {RW{1'b0}};
    assign job_ref_valid   = ref_valid_reg[job_port];
    assign job_ref_t3      = ref_t3_reg[job_port];
    assign job_ref_t3_corr = ref_t3_corr_reg[job_port];
    assign job_ref_t4      = ref_t4_reg[job_port];

    // Drive the outputs
    genvar g;
    generate
        for (g = 0; g < NP; g = g + 1) begin : g_out
            assign delay_value[g*IW+:IW] = delay_reg[g];
            assign nrr_value[g*RW+:RW]   = nrr_valid_reg[g] ? nrr_reg[g] : {RW{1'b0}};
            assign gate_count[g*8+:8]    = gate_count_reg[g];
        end
    endgenerate

    assign delay_valid   = delay_valid_reg;
    assign nrr_valid     = nrr_valid_reg;
    assign outlier_inc   = outlier_reg;
    assign div_req_valid = div_valid_reg;
    assign div_req_num   = div_num_reg;
    assign div_req_den   = div_den_reg;
    assign div_req_tag   = div_tag_reg;

endmodule
