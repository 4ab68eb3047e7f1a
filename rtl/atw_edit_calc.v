// Residence and checksum arithmetic

`include "atw_defs.vh"

module atw_edit_calc (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   port_rst,
    input  wire                   tx_sof,
    input  wire                   tx_ts_valid,
    input  wire [`ATW_TS_W-1:0]   tx_ts_local,
    input  wire [`ATW_TS_W-1:0]   ingress_ts,
    input  wire                   edit,
    input  wire                   add_link,
    input  wire [`ATW_IVL_W-1:0]  link_delay,
    input  wire [`ATW_IVL_W-1:0]  old_corr,
    input  wire                   old_seen,
    input  wire [15:0]            old_checksum,
    output wire                   diff_valid,
    output wire                   diff_ok,
    output wire                   new_valid,
    output wire [`ATW_IVL_W-1:0]  new_corr,
    output wire                   cks_valid,
    output wire [15:0]            cks_new
);

    localparam IW = `ATW_IVL_W;
    localparam TS_WAIT = 8;
    localparam DIFF_W = `ATW_NS_W + `ATW_TS_FRAC_W + 1;
    localparam [IW-1:0] SUB_PER_SEC = 64'd65536000000000;

    reg  [3:0]              ts_age_reg;
    reg  [3:0]              ts_age_next;
    reg                     ts_open_reg;
    reg                     ts_open_next;
    reg                     diff_valid_reg;
    reg                     diff_valid_next;
    reg                     diff_ok_reg;
    reg                     diff_ok_next;
    reg                     diff_wrap_reg;
    reg                     diff_wrap_next;
    reg  [DIFF_W-1:0]       diff_reg;
    reg  [DIFF_W-1:0]       diff_next;
    reg                     base_valid_reg;
    reg                     base_valid_next;
    reg  [IW-1:0]           base_reg;
    reg  [IW-1:0]           base_next;
    reg                     new_valid_reg;
    reg                     new_valid_next;
    reg  [IW-1:0]           new_corr_reg;
    reg  [IW-1:0]           new_corr_next;
    reg                     sum_valid_reg;
    reg                     sum_valid_next;
    reg  [18:0]             sum_reg;
    reg  [18:0]             sum_next;
    reg                     cks_valid_reg;
    reg                     cks_valid_next;
    reg  [15:0]             cks_new_reg;
    reg  [15:0]             cks_new_next;
    reg                     ts_take;
    reg  [16:0]             fold_a;
    reg  [15:0]             fold_b;
    reg  [16:0]             fold_c;
    reg  [15:0]             fold_d;
    reg  [15:0]             cks_result;

    assign diff_valid = diff_valid_reg;
    assign diff_ok = diff_ok_reg;
    assign new_valid = new_valid_reg;
    assign new_corr = new_corr_reg;
    assign cks_valid = cks_valid_reg;
    assign cks_new = cks_new_reg;

    // Form the residence time and the new correctionField
    always @(*) begin
        ts_age_next = ts_age_reg;
        ts_open_next = ts_open_reg;
        ts_take = 1'b0;
        diff_valid_next = diff_valid_reg;
        diff_ok_next = diff_ok_reg;
        diff_wrap_next = diff_wrap_reg;
        diff_next = diff_reg;
        base_valid_next = base_valid_reg;
        base_next = base_reg;
        new_valid_next = new_valid_reg;
        new_corr_next = new_corr_reg;
        sum_valid_next = sum_valid_reg;
        sum_next = sum_reg;
        cks_valid_next = cks_valid_reg;
        cks_new_next = cks_new_reg;

        // Wait for the egress timestamp of this sof
        if (ts_open_reg) begin
            ts_age_next = ts_age_reg + 1'b1;
            if (tx_ts_valid) begin
                ts_take = 1'b1;
                ts_open_next = 1'b0;
            end else if (ts_age_reg == TS_WAIT[3:0]) begin
                ts_open_next = 1'b0;
            end
        end
        if (ts_take) begin
            diff_valid_next = 1'b1;
            diff_next = {1'b0, tx_ts_local[`ATW_TS_NS], tx_ts_local[`ATW_TS_FRAC]} -
                        {1'b0, ingress_ts[`ATW_TS_NS], ingress_ts[`ATW_TS_FRAC]};
            diff_wrap_next = tx_ts_local[`ATW_TS_SEC] == ingress_ts[`ATW_TS_SEC] + 1'b1;
            diff_ok_next = (tx_ts_local[`ATW_TS_SEC] == ingress_ts[`ATW_TS_SEC]) ||
                           (tx_ts_local[`ATW_TS_SEC] == ingress_ts[`ATW_TS_SEC] + 1'b1);
        end

        // Old correction plus link delay, once the old field is in
        if (!base_valid_reg && old_seen && edit) begin
            base_valid_next = 1'b1;
            base_next = old_corr + (add_link ? link_delay : {IW{1'b0}});
        end

        // New correctionField
        if (!new_valid_reg && diff_valid_reg && diff_ok_reg && base_valid_reg) begin
            new_valid_next = 1'b1;
            new_corr_next = base_reg + {{(IW-DIFF_W){diff_reg[DIFF_W-1]}}, diff_reg} +
                            (diff_wrap_reg ? SUB_PER_SEC : {IW{1'b0}});
        end

        // Ones'-complement difference of the correction words
        if (!sum_valid_reg && new_valid_reg) begin
            sum_valid_next = 1'b1;
            sum_next = {3'd0, ~old_corr[63:48]} + {3'd0, ~old_corr[47:32]} +
                       {3'd0, ~old_corr[31:16]} + {3'd0, ~old_corr[15:0]} +
                       {3'd0, new_corr_reg[63:48]} + {3'd0, new_corr_reg[47:32]} +
                       {3'd0, new_corr_reg[31:16]} + {3'd0, new_corr_reg[15:0]};
        end

        // Fold into the old checksum
        fold_a = {1'b0, sum_reg[15:0]} + {14'd0, sum_reg[18:16]};
        fold_b = fold_a[15:0] + {15'd0, fold_a[16]};
        fold_c = {1'b0, ~old_checksum} + {1'b0, fold_b};
        fold_d = fold_c[15:0] + {15'd0, fold_c[16]};
        cks_result = ~fold_d;
        if (!cks_valid_reg && sum_valid_reg) begin
            cks_valid_next = 1'b1;
            cks_new_next = (cks_result == 16'd0) ? 16'hFFFF : cks_result;
        end

        // Restart for every frame
        if (tx_sof) begin
            ts_open_next = 1'b1;
            ts_age_next = 4'd1;
            diff_valid_next = 1'b0;
            base_valid_next = 1'b0;
            new_valid_next = 1'b0;
            sum_valid_next = 1'b0;
            cks_valid_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            ts_age_reg <= 4'd0;
            ts_open_reg <= 1'b0;
            diff_valid_reg <= 1'b0;
            diff_ok_reg <= 1'b0;
            diff_wrap_reg <= 1'b0;
            diff_reg <= {DIFF_W{1'b0}};
            base_valid_reg <= 1'b0;
            base_reg <= {IW{1'b0}};
            new_valid_reg <= 1'b0;
            new_corr_reg <= {IW{1'b0}};
            sum_valid_reg <= 1'b0;
            sum_reg <= 19'd0;
            cks_valid_reg <= 1'b0;
            cks_new_reg <= 16'd0;
        end else begin
            ts_age_reg <= ts_age_next;
            ts_open_reg <= ts_open_next;
            diff_valid_reg <= diff_valid_next;
            diff_ok_reg <= diff_ok_next;
            diff_wrap_reg <= diff_wrap_next;
            diff_reg <= diff_next;
            base_valid_reg <= base_valid_next;
            base_reg <= base_next;
            new_valid_reg <= new_valid_next;
            new_corr_reg <= new_corr_next;
            sum_valid_reg <= sum_valid_next;
            sum_reg <= sum_next;
            cks_valid_reg <= cks_valid_next;
            cks_new_reg <= cks_new_next;
        end
    end

endmodule
