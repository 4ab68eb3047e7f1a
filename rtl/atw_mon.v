// Atwater-PTP time monitor

`include "atw_defs.vh"

module atw_mon #(
    parameter NUM_DOMAINS = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [NUM_DOMAINS-1:0] dom_rst,

    // Register bus
    input  wire                       reg_valid,
    input  wire                       reg_write,
    input  wire [`ATW_REG_ADDR_W-1:0] reg_addr,
    input  wire [`ATW_REG_DATA_W-1:0] reg_wdata,
    output wire [`ATW_REG_DATA_W-1:0] reg_rdata,
    output wire                       reg_hit,

    // Domain clocks
    input wire [ NUM_DOMAINS*`ATW_TIME_W-1:0] dom_time,
    input wire [NUM_DOMAINS*`ATW_EPOCH_W-1:0] dom_step_epoch,

    input wire pps_in,

    // Accepted offsets from the servo
    input wire                  smp_valid,
    input wire [`ATW_DOM_W-1:0] smp_dom,
    input wire [`ATW_IVL_W-1:0] smp_offset,

    output wire [`ATW_IRQ_W-1:0] irq_event
);

    localparam ND = NUM_DOMAINS;
    localparam TW = `ATW_TIME_W;
    localparam EW = `ATW_EPOCH_W;
    localparam IW = `ATW_IVL_W;
    localparam DW = `ATW_REG_DATA_W;
    localparam SECW = `ATW_SEC_W;
    localparam NSW = `ATW_NS_W;

    localparam [31:0] ONE_SECOND_NS = 32'd1000000000;
    localparam [29:0] HALF_SECOND_NS = 30'd500000000;

    // Register offsets inside the block
    localparam [9:0] R_CFG = 10'h000;
    localparam [9:0] R_PRIMARY = 10'h004;
    localparam [9:0] R_SECONDARY = 10'h008;
    localparam [9:0] R_THRESHOLD = 10'h00C;
    localparam [9:0] R_PERSIST = 10'h010;
    localparam [9:0] R_PERIOD = 10'h014;
    localparam [9:0] R_STATUS = 10'h018;
    localparam [9:0] R_DIFF = 10'h01C;
    localparam [9:0] R_FAULTS = 10'h020;
    localparam [9:0] R_COMPARES = 10'h024;
    localparam [9:0] R_PPS_DOMAIN = 10'h030;
    localparam [9:0] R_PPS_AVG = 10'h034;
    localparam [9:0] R_PPS_OFFSET = 10'h038;
    localparam [9:0] R_PPS_LAST = 10'h03C;
    localparam [9:0] R_PPS_EDGES = 10'h040;
    localparam [9:0] R_PPS_AVERAGES = 10'h044;
    localparam [9:0] R_MAX_TE = 10'h100;

    // Configuration
    reg compare_enable_reg;
    reg pps_enable_reg;
    reg [1:0] primary_reg;
    reg [1:0] secondary_reg;
    reg [29:0] threshold_reg;
    reg [15:0] persist_reg;
    reg [31:0] period_reg;
    reg [1:0] pps_domain_reg;
    reg [3:0] pps_avg_reg;

    // Comparison pipeline
    reg [31:0] period_count_reg;
    reg [31:0] period_count_next;
    reg snap_valid_reg;
    reg [TW-1:0] snap_primary_reg;
    reg [TW-1:0] snap_secondary_reg;
    reg [EW-1:0] snap_primary_epoch_reg;
    reg [EW-1:0] snap_secondary_epoch_reg;
    reg snap_reset_reg;
    reg snap_moved_reg;
    reg diff_valid_reg;
    reg [SECW:0] delta_sec_reg;
    reg [NSW:0] delta_ns_reg;
    reg [32:0] delta_frac_reg;
    reg [EW-1:0] diff_primary_epoch_reg;
    reg [EW-1:0] diff_secondary_epoch_reg;
    reg diff_reset_reg;
    reg diff_moved_reg;
    reg judge_valid_reg;
    reg judge_exceed_reg;
    reg [31:0] judge_diff_ns_reg;
    reg [EW-1:0] judge_primary_epoch_reg;
    reg [EW-1:0] judge_secondary_epoch_reg;
    reg judge_reset_reg;
    reg judge_moved_reg;

    // Step epochs of the pair as last seen, and any advance since the last snapshot
    reg [EW-1:0] watch_primary_epoch_reg;
    reg [EW-1:0] watch_secondary_epoch_reg;
    reg moved_reg;

    // Comparison results
    reg primed_reg;
    reg [EW-1:0] last_primary_epoch_reg;
    reg [EW-1:0] last_secondary_epoch_reg;
    reg [15:0] run_reg;
    reg [15:0] run_next;
    reg fault_reg;
    reg active_reg;
    reg active_next;
    reg [31:0] last_diff_reg;
    reg [31:0] faults_reg;
    reg [31:0] compares_reg;
    reg irq_fault_reg;

    // 1PPS capture
    wire pps_sync;
    reg pps_prev_reg;
    reg pps_edge_reg;
    reg [NSW-1:0] pps_ns_reg;
    reg [EW-1:0] pps_epoch_reg;
    reg [37:0] pps_sum_reg;
    reg [8:0] pps_count_reg;
    reg [31:0] pps_offset_reg;
    reg [31:0] pps_last_reg;
    reg [31:0] pps_edges_reg;
    reg [31:0] pps_averages_reg;

    // Max |TE| per domain
    wire [ND*IW-1:0] max_te_bus;
    wire [ND*32-1:0] max_te_hi_bus;

    // Register read port
    reg [DW-1:0] rdata_reg;
    reg [DW-1:0] rdata_next;
    reg hit_reg;
    reg hit_next;

    // Decode the monitor window
    wire reg_in_window = ((reg_addr & `ATW_WIN_MASK) == `ATW_WIN_MON);
    wire [9:0] reg_offset = reg_addr[9:0];
    wire reg_is_max_te = (reg_offset[9:8] == R_MAX_TE[9:8]) && ({27'd0, reg_offset[7:3]} < ND);
    wire [1:0] reg_max_dom = reg_offset[4:3];
    wire       reg_known     = reg_is_max_te ||
                               (reg_offset == R_CFG) || (reg_offset == R_PRIMARY) ||
                               (reg_offset == R_SECONDARY) || (reg_offset == R_THRESHOLD) ||
                               (reg_offset == R_PERSIST) || (reg_offset == R_PERIOD) ||
                               (reg_offset == R_STATUS) || (reg_offset == R_DIFF) ||
                               (reg_offset == R_FAULTS) || (reg_offset == R_COMPARES) ||
                               (reg_offset == R_PPS_DOMAIN) || (reg_offset == R_PPS_AVG) ||
                               (reg_offset == R_PPS_OFFSET) || (reg_offset == R_PPS_LAST) ||
                               (reg_offset == R_PPS_EDGES) || (reg_offset == R_PPS_AVERAGES);
    wire reg_decoded = reg_valid && reg_in_window && reg_known && (reg_addr[1:0] == 2'd0);
    wire reg_wr = reg_decoded && reg_write;
    wire reg_rd = reg_decoded && !reg_write;

    // Pad the domain resets to the largest domain count
    wire [`ATW_MAX_DOMAINS-1:0] dom_rst_all;
    genvar d;
    generate
        for (d = 0; d < `ATW_MAX_DOMAINS; d = d + 1) begin : g_rst
            if (d < ND) begin : g_present
                assign dom_rst_all[d] = dom_rst[d];
            end else begin : g_absent
                assign dom_rst_all[d] = 1'b0;
            end
        end
    endgenerate

    // Configuration registers
    always @(posedge clk) begin
        if (!rst_n) begin
            compare_enable_reg <= 1'b0;
            pps_enable_reg     <= 1'b0;
            primary_reg        <= 2'd0;
            secondary_reg      <= 2'd1;
            threshold_reg      <= 30'd50;
            persist_reg        <= 16'd8;
            period_reg         <= 32'd9766;
            pps_domain_reg     <= 2'd0;
            pps_avg_reg        <= 4'd0;
        end else if (reg_wr) begin
            case (reg_offset)
                R_CFG: begin
                    compare_enable_reg <= reg_wdata[0];
                    pps_enable_reg     <= reg_wdata[1];
                end
                R_PRIMARY:    primary_reg <= reg_wdata[1:0];
                R_SECONDARY:  secondary_reg <= reg_wdata[1:0];
                R_THRESHOLD:  threshold_reg <= reg_wdata[29:0];
                R_PERSIST:    persist_reg <= reg_wdata[15:0];
                R_PERIOD:     period_reg <= reg_wdata;
                R_PPS_DOMAIN: pps_domain_reg <= reg_wdata[1:0];
                R_PPS_AVG:    pps_avg_reg <= reg_wdata[3:0];
                default: begin
                end
            endcase
        end
    end

    // Count down to the next comparison
    wire compare_now = compare_enable_reg && (period_count_reg == 32'd0);
    always @(*) begin
        if (!compare_enable_reg || (period_count_reg == 32'd0)) begin
            period_count_next = (period_reg == 32'd0) ? 32'd0 : period_reg - 32'd1;
        end else begin
            period_count_next = period_count_reg - 32'd1;
        end
    end

    // Take both clocks in the same cycle
    wire [TW-1:0] primary_time = dom_time[primary_reg*TW+:TW];
    wire [TW-1:0] secondary_time = dom_time[secondary_reg*TW+:TW];
    wire pair_in_range = ({30'd0, primary_reg} < ND) && ({30'd0, secondary_reg} < ND);
    wire pair_in_reset = !pair_in_range || dom_rst_all[primary_reg] || dom_rst_all[secondary_reg];

    // Form the difference, primary minus secondary
    wire [SECW-1:0] snap_primary_sec = snap_primary_reg[`ATW_TIME_SEC];
    wire [SECW-1:0] snap_secondary_sec = snap_secondary_reg[`ATW_TIME_SEC];
    wire [NSW-1:0] snap_primary_ns = snap_primary_reg[`ATW_TIME_NS];
    wire [NSW-1:0] snap_secondary_ns = snap_secondary_reg[`ATW_TIME_NS];
    wire [31:0] snap_primary_frac = snap_primary_reg[`ATW_TIME_FRAC];
    wire [31:0] snap_secondary_frac = snap_secondary_reg[`ATW_TIME_FRAC];

    // Judge the difference against the threshold in 2^-32 ns
    wire               diff_near = (delta_sec_reg == {(SECW+1){1'b0}}) ||
                                   (delta_sec_reg == {{SECW{1'b0}}, 1'b1}) ||
                                   (delta_sec_reg == {(SECW+1){1'b1}});
    wire signed [32:0] sec_as_ns = (delta_sec_reg == {{SECW{1'b0}}, 1'b1}) ? $signed(
        {1'b0, ONE_SECOND_NS}
    ) : (delta_sec_reg == {(SECW + 1) {1'b1}}) ? -$signed(
        {1'b0, ONE_SECOND_NS}
    ) : 33'sd0;
    wire signed [32:0] total_ns = sec_as_ns + $signed(
        {{(32 - NSW) {delta_ns_reg[NSW]}}, delta_ns_reg}
    );
    wire signed [65:0] total_fine = $signed(
        {total_ns, 32'd0}
    ) + $signed(
        {{33{delta_frac_reg[32]}}, delta_frac_reg}
    );
    wire [65:0] total_mag = total_fine[65] ? (~total_fine + 1'b1) : total_fine;
    wire exceed = !diff_near || (total_mag > {4'd0, threshold_reg, 32'd0});
    wire [33:0] whole_ns = total_fine[65:32];
    wire whole_fits = (whole_ns[33:31] == 3'b000) || (whole_ns[33:31] == 3'b111);
    wire [31:0]        diff_report = (!diff_near || !whole_fits) ?
                                     (delta_sec_reg[SECW] ? 32'h8000_0000 : 32'h7FFF_FFFF) :
                                     whole_ns[31:0];

    // Note every step of the pair between two snapshots, because sixteen
    // steps bring a 4-bit epoch back to the value of the last comparison
    wire pair_advance = (dom_step_epoch[primary_reg*EW+:EW] != watch_primary_epoch_reg) ||
                        (dom_step_epoch[secondary_reg*EW+:EW] != watch_secondary_epoch_reg);

    // Count persistent excess, skipping a comparison across a step
    wire judge_step = judge_moved_reg ||
                      (judge_primary_epoch_reg != last_primary_epoch_reg) ||
                      (judge_secondary_epoch_reg != last_secondary_epoch_reg);
    wire judge_use = judge_valid_reg && !judge_reset_reg && primed_reg && !judge_step;
    wire [15:0] persist_need = (persist_reg == 16'd0) ? 16'd1 : persist_reg;

    always @(*) begin
        run_next    = run_reg;
        active_next = active_reg;
        if (!compare_enable_reg || pair_in_reset || (judge_valid_reg && judge_reset_reg)) begin
            run_next    = 16'd0;
            active_next = 1'b0;
        end else if (judge_use) begin
            if (judge_exceed_reg) begin
                run_next    = (run_reg == 16'hFFFF) ? run_reg : run_reg + 16'd1;
                active_next = (run_next >= persist_need);
            end else begin
                run_next    = 16'd0;
                active_next = 1'b0;
            end
        end
    end

    wire fault_rise = active_next && !active_reg;

    wire [31:0] faults_next = count_step(
        faults_reg, reg_wr && (reg_offset == R_FAULTS), fault_rise
    );
    wire [31:0] compares_next = count_step(
        compares_reg, reg_wr && (reg_offset == R_COMPARES), judge_use
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            period_count_reg         <= 32'd0;
            snap_valid_reg           <= 1'b0;
            diff_valid_reg           <= 1'b0;
            judge_valid_reg          <= 1'b0;
            primed_reg               <= 1'b0;
            last_primary_epoch_reg   <= {EW{1'b0}};
            last_secondary_epoch_reg <= {EW{1'b0}};
            run_reg                  <= 16'd0;
            active_reg               <= 1'b0;
            fault_reg                <= 1'b0;
            last_diff_reg            <= 32'd0;
            faults_reg               <= 32'd0;
            compares_reg             <= 32'd0;
            irq_fault_reg            <= 1'b0;
            moved_reg                <= 1'b0;
        end else begin
            period_count_reg <= period_count_next;
            moved_reg        <= !compare_now && (moved_reg || pair_advance);
            snap_valid_reg   <= compare_now;
            diff_valid_reg   <= snap_valid_reg;
            judge_valid_reg  <= diff_valid_reg;
            run_reg          <= run_next;
            active_reg       <= active_next;
            irq_fault_reg    <= fault_rise;

            // Track the epochs of the last comparison, and skip the next one after a reset
            if (!compare_enable_reg || pair_in_reset || (judge_valid_reg && judge_reset_reg)) begin
                primed_reg <= 1'b0;
            end else if (judge_valid_reg) begin
                primed_reg               <= 1'b1;
                last_primary_epoch_reg   <= judge_primary_epoch_reg;
                last_secondary_epoch_reg <= judge_secondary_epoch_reg;
            end

            if (judge_use) begin
                last_diff_reg <= judge_diff_ns_reg;
            end

            // Sticky fault, cleared by writing 1
            if (fault_rise) begin
                fault_reg <= 1'b1;
            end else if (reg_wr && (reg_offset == R_STATUS) && reg_wdata[0]) begin
                fault_reg <= 1'b0;
            end

            faults_reg   <= faults_next;
            compares_reg <= compares_next;
        end
    end

    // Datapath of the comparison, qualified by the valid stages
    always @(posedge clk) begin
        watch_primary_epoch_reg   <= dom_step_epoch[primary_reg*EW+:EW];
        watch_secondary_epoch_reg <= dom_step_epoch[secondary_reg*EW+:EW];
        if (compare_now) begin
            snap_primary_reg         <= primary_time;
            snap_secondary_reg       <= secondary_time;
            snap_primary_epoch_reg   <= dom_step_epoch[primary_reg*EW+:EW];
            snap_secondary_epoch_reg <= dom_step_epoch[secondary_reg*EW+:EW];
            snap_reset_reg           <= pair_in_reset;
            snap_moved_reg           <= moved_reg || pair_advance;
        end
        if (snap_valid_reg) begin
            delta_sec_reg            <= {1'b0, snap_primary_sec} - {1'b0, snap_secondary_sec};
            delta_ns_reg             <= {1'b0, snap_primary_ns} - {1'b0, snap_secondary_ns};
            delta_frac_reg           <= {1'b0, snap_primary_frac} - {1'b0, snap_secondary_frac};
            diff_primary_epoch_reg   <= snap_primary_epoch_reg;
            diff_secondary_epoch_reg <= snap_secondary_epoch_reg;
            diff_reset_reg           <= snap_reset_reg;
            diff_moved_reg           <= snap_moved_reg;
        end
        if (diff_valid_reg) begin
            judge_exceed_reg          <= exceed;
            judge_diff_ns_reg         <= diff_report;
            judge_primary_epoch_reg   <= diff_primary_epoch_reg;
            judge_secondary_epoch_reg <= diff_secondary_epoch_reg;
            judge_reset_reg           <= diff_reset_reg;
            judge_moved_reg           <= diff_moved_reg;
        end
    end

    // Synchronize the 1PPS input
    atw_cdc_sync #(
        .WIDTH (1),
        .STAGES(2)
    ) u_pps_sync (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (pps_in),
        .q    (pps_sync)
    );

    // Offset of a captured time from the nearest second
    wire [NSW-1:0] pps_ns_now = dom_time[pps_domain_reg*TW+`ATW_FRAC_W+:NSW];
    wire [EW-1:0] pps_epoch_now = dom_step_epoch[pps_domain_reg*EW+:EW];
    wire pps_dom_ok = ({30'd0, pps_domain_reg} < ND) && !dom_rst_all[pps_domain_reg];
    wire [31:0]     pps_offset_now = (pps_ns_reg >= HALF_SECOND_NS) ?
                                     ({2'b00, pps_ns_reg} - ONE_SECOND_NS) : {2'b00, pps_ns_reg};
    wire [3:0] pps_shift = (pps_avg_reg > 4'd8) ? 4'd8 : pps_avg_reg;
    wire [8:0] pps_target = 9'd1 << pps_shift;
    wire [37:0] pps_sum_now = pps_sum_reg + {{6{pps_offset_now[31]}}, pps_offset_now};
    // The mean of offsets below half a second always fits in 32 bits
    /* verilator lint_off UNUSEDSIGNAL */
    wire [37:0] pps_mean = $signed(pps_sum_now) >>> pps_shift;
    /* verilator lint_on UNUSEDSIGNAL */
    wire pps_restart = !pps_enable_reg || !pps_dom_ok || (pps_epoch_reg != pps_epoch_now);
    wire [31:0] pps_edges_next = count_step(
        pps_edges_reg, reg_wr && (reg_offset == R_PPS_EDGES), pps_edge_reg && !pps_restart
    );
    wire [31:0] pps_averages_next = count_step(
        pps_averages_reg,
        reg_wr && (reg_offset == R_PPS_AVERAGES),
        pps_edge_reg && !pps_restart && (pps_count_reg + 9'd1 >= pps_target)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            pps_prev_reg     <= 1'b0;
            pps_edge_reg     <= 1'b0;
            pps_sum_reg      <= 38'd0;
            pps_count_reg    <= 9'd0;
            pps_epoch_reg    <= {EW{1'b0}};
            pps_offset_reg   <= 32'd0;
            pps_last_reg     <= 32'd0;
            pps_edges_reg    <= 32'd0;
            pps_averages_reg <= 32'd0;
        end else begin
            pps_prev_reg  <= pps_sync;
            pps_edge_reg  <= pps_sync && !pps_prev_reg && pps_enable_reg && pps_dom_ok;
            pps_epoch_reg <= pps_epoch_now;

            // Restart the average after a step, a reset or a new setting
            if (pps_restart || (reg_wr && ((reg_offset == R_PPS_AVG) || (reg_offset == R_PPS_DOMAIN)))) begin
                pps_sum_reg   <= 38'd0;
                pps_count_reg <= 9'd0;
            end else if (pps_edge_reg) begin
                pps_last_reg <= pps_offset_now;
                if (pps_count_reg + 9'd1 >= pps_target) begin
                    pps_offset_reg <= pps_mean[31:0];
                    pps_sum_reg    <= 38'd0;
                    pps_count_reg  <= 9'd0;
                end else begin
                    pps_sum_reg   <= pps_sum_now;
                    pps_count_reg <= pps_count_reg + 9'd1;
                end
            end

            pps_edges_reg    <= pps_edges_next;
            pps_averages_reg <= pps_averages_next;
        end
    end

    // Capture the nanoseconds at the edge
    always @(posedge clk) begin
        if (pps_sync && !pps_prev_reg) begin
            pps_ns_reg <= pps_ns_now;
        end
    end

    // Track max |TE| per domain
    wire [IW-1:0] smp_mag = smp_offset[IW-1] ?
                            ((smp_offset == {1'b1, {(IW-1){1'b0}}}) ? {1'b0, {(IW-1){1'b1}}} :
                                                                      (~smp_offset + 1'b1)) :
                            smp_offset;

    generate
        for (d = 0; d < ND; d = d + 1) begin : g_max_te
            wire          reg_here = reg_is_max_te && (reg_max_dom == d);
            reg  [IW-1:0] max_reg;
            reg  [  31:0] hi_latch_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    max_reg      <= {IW{1'b0}};
                    hi_latch_reg <= 32'd0;
                end else begin
                    if (reg_wr && reg_here) begin
                        max_reg <= {IW{1'b0}};
                    end else if (smp_valid && (smp_dom == d) && (smp_mag > max_reg)) begin
                        max_reg <= smp_mag;
                    end
                    if (reg_rd && reg_here && !reg_offset[2]) begin
                        hi_latch_reg <= max_reg[IW-1:32];
                    end
                end
            end

            assign max_te_bus[d*IW+:IW]    = max_reg;
            assign max_te_hi_bus[d*32+:32] = hi_latch_reg;
        end
    endgenerate

    // Saturating counter with clear on write
    function [31:0] count_step;
        input [31:0] value;
        input clear;
        input increment;
        begin
            if (clear) begin
                count_step = {31'd0, increment};
            end else if (increment && (value != 32'hFFFF_FFFF)) begin
                count_step = value + 32'd1;
            end else begin
                count_step = value;
            end
        end
    endfunction

    // Read mux
    always @(*) begin
        hit_next   = reg_decoded;
        rdata_next = {DW{1'b0}};
        if (reg_rd) begin
            if (reg_is_max_te) begin
                rdata_next = reg_offset[2] ? max_te_hi_bus[reg_max_dom*32 +: 32] :
                                             max_te_bus[reg_max_dom*IW +: 32];
            end else begin
                case (reg_offset)
                    R_CFG:        rdata_next = {30'd0, pps_enable_reg, compare_enable_reg};
                    R_PRIMARY:    rdata_next = {30'd0, primary_reg};
                    R_SECONDARY:  rdata_next = {30'd0, secondary_reg};
                    R_THRESHOLD:  rdata_next = {2'd0, threshold_reg};
                    R_PERSIST:    rdata_next = {16'd0, persist_reg};
                    R_PERIOD:     rdata_next = period_reg;
                    R_STATUS:     rdata_next = {run_reg, 14'd0, active_reg, fault_reg};
                    R_DIFF:       rdata_next = last_diff_reg;
                    R_FAULTS:     rdata_next = faults_reg;
                    R_COMPARES:   rdata_next = compares_reg;
                    R_PPS_DOMAIN: rdata_next = {30'd0, pps_domain_reg};
                    R_PPS_AVG:    rdata_next = {28'd0, pps_avg_reg};
                    R_PPS_OFFSET: rdata_next = pps_offset_reg;
                    R_PPS_LAST:   rdata_next = pps_last_reg;
                    R_PPS_EDGES:  rdata_next = pps_edges_reg;
                    default:      rdata_next = pps_averages_reg;
                endcase
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rdata_reg <= {DW{1'b0}};
            hit_reg   <= 1'b0;
        end else begin
            rdata_reg <= rdata_next;
            hit_reg   <= hit_next;
        end
    end

    assign reg_rdata = rdata_reg;
    assign reg_hit   = hit_reg;
    assign irq_event = {{(`ATW_IRQ_W - 1) {1'b0}}, irq_fault_reg} << `ATW_IRQ_MON_FAULT;

endmodule
