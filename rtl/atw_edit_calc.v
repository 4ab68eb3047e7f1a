// Editor field arithmetic

`include "atw_defs.vh"

module atw_edit_calc (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    port_rst,
    input wire                    tx_sof,
    input wire                    phase_valid,
    input wire [`ATW_PHASE_W-1:0] phase,
    input wire                    tx_ts_valid,
    input wire [   `ATW_TS_W-1:0] tx_ts_dom,

    input wire                  edit,
    input wire                  origin_now,
    input wire                  add_link,
    input wire [`ATW_IVL_W-1:0] link_delay,
    input wire [`ATW_IVL_W-1:0] old_corr,
    input wire                  old_seen,
    input wire [          15:0] old_checksum,

    input wire                        head_run_ok,
    input wire [      `ATW_IVL_W-1:0] head_run,
    input wire                        head_prod_ready,
    input wire [`ATW_EDIT_PROD_W-1:0] head_prod,
    input wire [`ATW_EDIT_PROD_W-1:0] head_acc,

    output wire                    phase_done,
    output wire [`ATW_PHASE_W-1:0] phase_used,
    output wire                    edit_bad,
    output wire                    new_valid,
    output wire [  `ATW_IVL_W-1:0] new_corr,
    output wire                    cks_valid,
    output wire [            15:0] cks_new,
    output wire                    origin_valid,
    output wire [  `ATW_WTS_W-1:0] origin
);

    localparam IW = `ATW_IVL_W;
    localparam PW = `ATW_EDIT_PROD_W;
    localparam SHIFT = `ATW_RATE_SHIFT - `ATW_EDIT_LOW_W;
    localparam PHASE_WAIT = 3;
    localparam TS_WAIT = 8;

    reg                      open_reg;
    reg                      open_next;
    reg [               1:0] window_reg;
    reg [               1:0] window_next;
    reg                      seen_reg;
    reg                      seen_next;
    reg [  `ATW_PHASE_W-1:0] phase_reg;
    reg [  `ATW_PHASE_W-1:0] phase_next;
    reg [               3:0] ts_age_reg;
    reg [               3:0] ts_age_next;
    reg                      ts_open_reg;
    reg                      ts_open_next;
    reg                      dep_wait_reg;
    reg                      dep_wait_next;
    reg                      dep_valid_reg;
    reg                      dep_valid_next;
    reg                      org_valid_reg;
    reg                      org_valid_next;
    reg [    `ATW_WTS_W-1:0] org_reg;
    reg [    `ATW_WTS_W-1:0] org_next;
    reg [`ATW_TS_FRAC_W-1:0] org_frac_reg;
    reg [`ATW_TS_FRAC_W-1:0] org_frac_next;
    reg                      base_valid_reg;
    reg                      base_valid_next;
    reg                      run_in_reg;
    reg                      run_in_next;
    reg [            IW-1:0] base_reg;
    reg [            IW-1:0] base_next;
    reg                      new_valid_reg;
    reg                      new_valid_next;
    reg [            IW-1:0] new_corr_reg;
    reg [            IW-1:0] new_corr_next;
    reg                      cks_valid_reg;
    reg                      cks_valid_next;
    reg [              15:0] cks_new_reg;
    reg [              15:0] cks_new_next;

    reg                      phase_now;
    reg                      window_end;
    reg [  `ATW_PHASE_W-1:0] used_phase;
    reg [            PW-1:0] total;
    reg [            IW-1:0] scaled;
    reg [            IW-1:0] base_left;
    reg [            IW-1:0] base_right;
    reg [            IW-1:0] new_add;
    reg [              18:0] sum;
    reg [              16:0] fold_a;
    reg [              15:0] fold_b;
    reg [              16:0] fold_c;
    reg [              15:0] fold_d;
    reg [              15:0] cks_result;

    assign phase_done   = window_end;
    assign phase_used   = used_phase;
    assign edit_bad     = dep_valid_reg && !head_run_ok && !origin_now;
    assign new_valid    = new_valid_reg;
    assign new_corr     = new_corr_reg;
    assign cks_valid    = cks_valid_reg;
    assign cks_new      = cks_new_reg;
    assign origin_valid = org_valid_reg;
    assign origin       = org_reg;

    always @(*) begin
        open_next = open_reg;
        window_next = window_reg;
        seen_next = seen_reg;
        phase_next = phase_reg;
        ts_age_next = ts_age_reg;
        ts_open_next = ts_open_reg;
        dep_wait_next = 1'b0;
        dep_valid_next = dep_valid_reg;
        org_valid_next = org_valid_reg;
        org_next = org_reg;
        org_frac_next = org_frac_reg;
        base_valid_next = base_valid_reg;
        run_in_next = run_in_reg;
        base_next = base_reg;
        new_valid_next = new_valid_reg;
        new_corr_next = new_corr_reg;
        cks_valid_next = cks_valid_reg;
        cks_new_next = cks_new_reg;

        // Take the departure phase by the rule of the TSU
        phase_now = phase_valid && (tx_sof || (open_reg && !seen_reg));
        window_end = !tx_sof && open_reg && window_reg == PHASE_WAIT[1:0];
        used_phase = (phase_now || seen_reg) ? (phase_now ? phase : phase_reg) :
                     {`ATW_PHASE_W{1'b0}};
        if (open_reg) begin
            window_next = window_reg + 1'b1;
            if (phase_now) begin
                seen_next  = 1'b1;
                phase_next = phase;
            end
            if (window_end) begin
                open_next = 1'b0;
            end
        end

        // Wait for the rate unit, which adds the phase one cycle after it is known
        if (window_end) begin
            dep_wait_next = 1'b1;
        end
        if (dep_wait_reg) begin
            dep_valid_next = 1'b1;
        end

        // Domain time at departure for a new originTimestamp
        if (ts_open_reg) begin
            ts_age_next = ts_age_reg + 1'b1;
            if (tx_ts_valid) begin
                ts_open_next   = 1'b0;
                org_valid_next = 1'b1;
                org_next       = {tx_ts_dom[`ATW_TS_SEC], 2'b00, tx_ts_dom[`ATW_TS_NS]};
                org_frac_next  = tx_ts_dom[`ATW_TS_FRAC];
            end else if (ts_age_reg == TS_WAIT[3:0]) begin
                ts_open_next = 1'b0;
            end
        end

        // Old correction plus link delay, then plus the run once it is final
        base_left  = base_valid_reg ? base_reg : old_corr;
        base_right = base_valid_reg ? head_run : (add_link ? link_delay : {IW{1'b0}});
        if (!base_valid_reg && old_seen && edit) begin
            base_valid_next = 1'b1;
            base_next       = base_left + base_right;
        end
        if (base_valid_reg && !run_in_reg && dep_valid_reg && !origin_now) begin
            run_in_next = 1'b1;
            base_next   = base_left + base_right;
        end

        // New correctionField, rounded down to 2^-16 ns
        total   = head_prod + head_acc;
        scaled  = {{(IW - (PW - SHIFT)) {total[PW-1]}}, total[PW-1:SHIFT]};
        new_add = origin_now ? {{(IW - `ATW_TS_FRAC_W) {1'b0}}, org_frac_reg} : scaled;
        if (!new_valid_reg && base_valid_reg) begin
            if (origin_now) begin
                if (org_valid_reg) begin
                    new_valid_next = 1'b1;
                    new_corr_next  = base_reg + new_add;
                end
            end else if (run_in_reg && head_run_ok && head_prod_ready) begin
                new_valid_next = 1'b1;
                new_corr_next  = base_reg + new_add;
            end
        end

        // Incremental UDP checksum from the old and new correction words
        sum = {3'd0, ~old_corr[63:48]} + {3'd0, ~old_corr[47:32]} +
              {3'd0, ~old_corr[31:16]} + {3'd0, ~old_corr[15:0]} +
              {3'd0, new_corr_reg[63:48]} + {3'd0, new_corr_reg[47:32]} +
              {3'd0, new_corr_reg[31:16]} + {3'd0, new_corr_reg[15:0]};
        fold_a = {1'b0, sum[15:0]} + {14'd0, sum[18:16]};
        fold_b = fold_a[15:0] + {15'd0, fold_a[16]};
        fold_c = {1'b0, ~old_checksum} + {1'b0, fold_b};
        fold_d = fold_c[15:0] + {15'd0, fold_c[16]};
        cks_result = ~fold_d;
        if (!cks_valid_reg && new_valid_reg) begin
            cks_valid_next = 1'b1;
            cks_new_next   = (cks_result == 16'd0) ? 16'hFFFF : cks_result;
        end

        // Restart for every frame
        if (tx_sof) begin
            open_next       = 1'b1;
            window_next     = 2'd1;
            seen_next       = phase_valid;
            phase_next      = phase;
            ts_open_next    = 1'b1;
            ts_age_next     = 4'd1;
            dep_wait_next   = 1'b0;
            dep_valid_next  = 1'b0;
            org_valid_next  = 1'b0;
            base_valid_next = 1'b0;
            run_in_next     = 1'b0;
            new_valid_next  = 1'b0;
            cks_valid_next  = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || port_rst) begin
            open_reg       <= 1'b0;
            window_reg     <= 2'd0;
            seen_reg       <= 1'b0;
            ts_age_reg     <= 4'd0;
            ts_open_reg    <= 1'b0;
            dep_wait_reg   <= 1'b0;
            dep_valid_reg  <= 1'b0;
            org_valid_reg  <= 1'b0;
            base_valid_reg <= 1'b0;
            run_in_reg     <= 1'b0;
            new_valid_reg  <= 1'b0;
            cks_valid_reg  <= 1'b0;
        end else begin
            open_reg       <= open_next;
            window_reg     <= window_next;
            seen_reg       <= seen_next;
            ts_age_reg     <= ts_age_next;
            ts_open_reg    <= ts_open_next;
            dep_wait_reg   <= dep_wait_next;
            dep_valid_reg  <= dep_valid_next;
            org_valid_reg  <= org_valid_next;
            base_valid_reg <= base_valid_next;
            run_in_reg     <= run_in_next;
            new_valid_reg  <= new_valid_next;
            cks_valid_reg  <= cks_valid_next;
        end
    end

    // Datapath without reset
    always @(posedge clk) begin
        phase_reg    <= phase_next;
        org_reg      <= org_next;
        org_frac_reg <= org_frac_next;
        base_reg     <= base_next;
        new_corr_reg <= new_corr_next;
        cks_new_reg  <= cks_new_next;
    end

endmodule
