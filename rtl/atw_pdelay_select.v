// Atwater-PTP peer delay window selector

`include "atw_defs.vh"

module atw_pdelay_select #(
    parameter NUM_PORTS    = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire        [   NUM_PORTS-1:0] port_clear,
    input  wire                           cfg_min,
    input  wire        [             2:0] cfg_window,
    input  wire                           push_valid,
    input  wire        [PORT_INDEX_W-1:0] push_port,
    input  wire signed [  `ATW_IVL_W-1:0] push_value,
    output wire                           sel_valid,
    output wire signed [  `ATW_IVL_W-1:0] sel_value
);

    localparam NP = NUM_PORTS;
    localparam IW = `ATW_IVL_W;
    localparam EW = 48;
    localparam WMAX = 7;
    localparam NUM_PAIRS = WMAX * (WMAX - 1) / 2;

    reg signed [       EW-1:0] entry_reg         [0:NP*WMAX-1];
    reg signed [       EW-1:0] entry_next        [0:NP*WMAX-1];
    reg        [          2:0] count_reg         [     0:NP-1];
    reg        [          2:0] count_next        [     0:NP-1];
    reg        [          2:0] write_reg         [     0:NP-1];
    reg        [          2:0] write_next        [     0:NP-1];

    // Pipeline stage 1: window after the push and its pairwise order
    reg                        stage1_valid_reg;
    reg                        stage1_bypass_reg;
    reg        [          2:0] stage1_count_reg;
    reg signed [       IW-1:0] stage1_raw_reg;
    reg signed [       EW-1:0] stage1_entry_reg  [   0:WMAX-1];
    reg        [NUM_PAIRS-1:0] stage1_less_reg;
    reg        [          2:0] stage1_count_next;
    reg signed [       EW-1:0] stage1_entry_next [   0:WMAX-1];
    reg        [NUM_PAIRS-1:0] stage1_less_next;

    // Pipeline stage 2: chosen entry
    reg                        stage2_valid_reg;
    reg signed [       IW-1:0] stage2_value_reg;
    reg signed [       IW-1:0] stage2_value_next;

    reg        [          2:0] window_size;
    reg signed [       EW-1:0] push_clamped;
    reg        [          2:0] rank              [   0:WMAX-1];
    reg        [          2:0] target_rank;

    // Treat window 0 as 1
    always @(*) begin
        window_size = (cfg_window == 3'd0) ? 3'd1 : cfg_window;
    end

    // Clamp the delay to the stored width
    always @(*) begin
        if (!push_value[IW-1] && (|push_value[IW-2:EW-1])) begin
            push_clamped = {1'b0, {(EW - 1) {1'b1}}};
        end else if (push_value[IW-1] && !(&push_value[IW-2:EW-1])) begin
            push_clamped = {1'b1, {(EW - 1) {1'b0}}};
        end else begin
            push_clamped = push_value[EW-1:0];
        end
    end

    // Write the window of the pushed port
    always @(*) begin : window_write
        integer p;
        integer i;

        for (p = 0; p < NP; p = p + 1) begin
            count_next[p] = count_reg[p];
            write_next[p] = write_reg[p];
            for (i = 0; i < WMAX; i = i + 1) begin
                entry_next[p*WMAX+i] = entry_reg[p*WMAX+i];
            end

            if (push_valid && (push_port == p[PORT_INDEX_W-1:0])) begin
                for (i = 0; i < WMAX; i = i + 1) begin
                    if (write_reg[p] == i[2:0]) begin
                        entry_next[p*WMAX+i] = push_clamped;
                    end
                end
                write_next[p] = (write_reg[p] + 3'd1 >= window_size) ? 3'd0 : write_reg[p] + 3'd1;
                count_next[p] = (count_reg[p] >= window_size) ? window_size : count_reg[p] + 3'd1;
            end

            if (port_clear[p]) begin
                count_next[p] = 3'd0;
                write_next[p] = 3'd0;
            end
        end
    end

    // Order every pair of the window after the push
    always @(*) begin : pair_order
        integer p;
        integer i;
        integer j;
        integer k;

        stage1_count_next = 3'd1;
        for (p = 0; p < NP; p = p + 1) begin
            if (push_port == p[PORT_INDEX_W-1:0]) begin
                stage1_count_next = (count_reg[p] >= window_size) ? window_size : count_reg[p] + 3'd1;
            end
        end

        for (i = 0; i < WMAX; i = i + 1) begin
            stage1_entry_next[i] = {EW{1'b0}};
            for (p = 0; p < NP; p = p + 1) begin
                if (push_port == p[PORT_INDEX_W-1:0]) begin
                    stage1_entry_next[i] = (write_reg[p] == i[2:0]) ? push_clamped : entry_reg[p*WMAX+i];
                end
            end
        end

        k = 0;
        for (i = 0; i < WMAX; i = i + 1) begin
            for (j = i + 1; j < WMAX; j = j + 1) begin
                stage1_less_next[k] = stage1_entry_next[j] < stage1_entry_next[i];
                k                   = k + 1;
            end
        end
    end

    // Rank each entry, ties broken by position
    always @(*) begin : rank_select
        integer i;
        integer j;
        integer k;

        for (i = 0; i < WMAX; i = i + 1) begin
            rank[i] = 3'd0;
        end
        k = 0;
        for (i = 0; i < WMAX; i = i + 1) begin
            for (j = i + 1; j < WMAX; j = j + 1) begin
                if (j < stage1_count_reg) begin
                    if (stage1_less_reg[k]) begin
                        rank[i] = rank[i] + 3'd1;
                    end else begin
                        rank[j] = rank[j] + 3'd1;
                    end
                end
                k = k + 1;
            end
        end

        target_rank       = cfg_min ? 3'd0 : ((stage1_count_reg - 3'd1) >> 1);

        stage2_value_next = stage1_raw_reg;
        if (!stage1_bypass_reg) begin
            for (i = 0; i < WMAX; i = i + 1) begin
                if ((i < stage1_count_reg) && (rank[i] == target_rank)) begin
                    stage2_value_next = {
                        {(IW - EW) {stage1_entry_reg[i][EW-1]}}, stage1_entry_reg[i]
                    };
                end
            end
        end
    end

    always @(posedge clk) begin : control_registers
        integer p;

        if (!rst_n) begin
            for (p = 0; p < NP; p = p + 1) begin
                count_reg[p] <= 3'd0;
                write_reg[p] <= 3'd0;
            end
            stage1_valid_reg <= 1'b0;
            stage2_valid_reg <= 1'b0;
        end else begin
            for (p = 0; p < NP; p = p + 1) begin
                count_reg[p] <= count_next[p];
                write_reg[p] <= write_next[p];
            end
            stage1_valid_reg <= push_valid;
            stage2_valid_reg <= stage1_valid_reg;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        integer i;

        for (i = 0; i < NP * WMAX; i = i + 1) begin
            entry_reg[i] <= entry_next[i];
        end
        for (i = 0; i < WMAX; i = i + 1) begin
            stage1_entry_reg[i] <= stage1_entry_next[i];
        end
        stage1_less_reg   <= stage1_less_next;
        stage1_count_reg  <= stage1_count_next;
        stage1_raw_reg    <= push_value;
        stage1_bypass_reg <= (window_size == 3'd1);
        stage2_value_reg  <= stage2_value_next;
    end

    assign sel_valid = stage2_valid_reg;
    assign sel_value = stage2_value_reg;

endmodule
