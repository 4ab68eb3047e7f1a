// Atwater-PTP peer delay window selector

`include "atw_defs.vh"

module atw_pdelay_select #(
    parameter WINDOW_W = 342
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         cfg_min,
    input  wire        [           2:0] cfg_window,
    input  wire                         push_valid,
    input  wire signed [`ATW_IVL_W-1:0] push_value,
    input  wire        [  WINDOW_W-1:0] window,
    input  wire                         window_current,
    output reg         [  WINDOW_W-1:0] window_next,
    output wire                         sel_valid,
    output wire signed [`ATW_IVL_W-1:0] sel_value
);

    localparam IW = `ATW_IVL_W;
    localparam EW = 48;
    localparam WMAX = 7;
    localparam NUM_PAIRS = WMAX * (WMAX - 1) / 2;
    localparam COUNT_LSB = WMAX * EW;
    localparam WRITE_LSB = COUNT_LSB + 3;

    // Window of the job port in the working register
    reg signed [       EW-1:0] entry             [0:WMAX-1];
    reg        [          2:0] count;
    reg        [          2:0] write;

    // Pipeline stage 1: window after the push and its pairwise order
    reg                        stage1_valid_reg;
    reg                        stage1_bypass_reg;
    reg        [          2:0] stage1_count_reg;
    reg signed [       IW-1:0] stage1_raw_reg;
    reg        [NUM_PAIRS-1:0] stage1_less_reg;
    reg        [          2:0] stage1_count_next;
    reg signed [       EW-1:0] stage1_entry_next [0:WMAX-1];
    reg        [NUM_PAIRS-1:0] stage1_less_next;

    // Pipeline stage 2: chosen entry
    reg                        stage2_valid_reg;
    reg signed [       IW-1:0] stage2_value_reg;
    reg signed [       IW-1:0] stage2_value_next;

    reg        [          2:0] window_size;
    reg signed [       EW-1:0] push_clamped;
    reg        [          2:0] write_step;
    reg        [          2:0] rank              [0:WMAX-1];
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

    // Unpack the window, empty once its record was cleared in the job
    always @(*) begin : window_unpack
        integer i;

        for (i = 0; i < WMAX; i = i + 1) begin
            entry[i] = window[i*EW+:EW];
        end
        count = window_current ? window[COUNT_LSB+:3] : 3'd0;
        write = window_current ? window[WRITE_LSB+:3] : 3'd0;
    end

    // Write the push into the window
    always @(*) begin : window_write
        integer i;

        for (i = 0; i < WMAX; i = i + 1) begin
            stage1_entry_next[i] = (write == i[2:0]) ? push_clamped : entry[i];
        end
        stage1_count_next = (count >= window_size) ? window_size : count + 3'd1;
        write_step        = (write + 3'd1 >= window_size) ? 3'd0 : write + 3'd1;

        for (i = 0; i < WMAX; i = i + 1) begin
            window_next[i*EW+:EW] = stage1_entry_next[i];
        end
        window_next[COUNT_LSB+:3] = stage1_count_next;
        window_next[WRITE_LSB+:3] = write_step;
    end

    // Order every pair of the window after the push
    always @(*) begin : pair_order
        integer i;
        integer j;
        integer k;

        k = 0;
        for (i = 0; i < WMAX; i = i + 1) begin
            for (j = i + 1; j < WMAX; j = j + 1) begin
                stage1_less_next[k] = stage1_entry_next[j] < stage1_entry_next[i];
                k                   = k + 1;
            end
        end
    end

    // Rank each entry, ties broken by position. The working register holds
    // the window after the push from the cycle after it.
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
                    stage2_value_next = {{(IW - EW) {entry[i][EW-1]}}, entry[i]};
                end
            end
        end
    end

    always @(posedge clk) begin : control_registers
        if (!rst_n) begin
            stage1_valid_reg <= 1'b0;
            stage2_valid_reg <= 1'b0;
        end else begin
            stage1_valid_reg <= push_valid;
            stage2_valid_reg <= stage1_valid_reg;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin : datapath_registers
        stage1_less_reg   <= stage1_less_next;
        stage1_count_reg  <= stage1_count_next;
        stage1_raw_reg    <= push_value;
        stage1_bypass_reg <= (window_size == 3'd1);
        stage2_value_reg  <= stage2_value_next;
    end

    assign sel_valid = stage2_valid_reg;
    assign sel_value = stage2_value_reg;

endmodule
