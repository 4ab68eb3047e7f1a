// Atwater-PTP sync relay state

`include "atw_defs.vh"

module atw_sync_relay #(
    parameter NUM_PORTS    = 4,
    parameter NUM_DOMAINS  = 4,
    parameter PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    parameter DOM_INDEX_W  = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1,
    parameter DP_INDEX_W   = (NUM_DOMAINS * NUM_PORTS > 1) ? $clog2(NUM_DOMAINS * NUM_PORTS) : 1
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [            NUM_PORTS-1:0] port_rst,
    input wire [          NUM_DOMAINS-1:0] dom_rst,
    input wire [NUM_DOMAINS*NUM_PORTS-1:0] one_step_oper,
    input wire [            NUM_PORTS-1:0] sync_busy_next,
    input wire [            NUM_PORTS-1:0] fu_busy_next,

    input wire [DOM_INDEX_W-1:0] cmd_dom,
    input wire                   cmd_post,
    input wire                   cmd_post_gm,
    input wire [  NUM_PORTS-1:0] cmd_post_mask,
    input wire                   cmd_context_clear,
    input wire                   cmd_publish,
    input wire [`ATW_RATE_W-1:0] pub_rate,
    input wire [ DP_INDEX_W-1:0] cmd_dp,
    input wire                   cmd_sync_sent,
    input wire                   cmd_sync_one_step,
    input wire                   cmd_rec_in,
    input wire                   cmd_fu_sent,

    input  wire [DP_INDEX_W-1:0] rd_dp,
    output wire [           1:0] rd_state,
    output wire                  rd_gm,
    output wire [          15:0] rd_seq,
    output wire [           3:0] rd_slot,

    input  wire [DOM_INDEX_W-1:0] rd_dom,
    output wire                   rd_context_ready,
    output wire [`ATW_RATE_W-1:0] rd_rate,

    output wire                    sync_pick_valid,
    output wire [ DOM_INDEX_W-1:0] sync_pick_dom,
    output wire [PORT_INDEX_W-1:0] sync_pick_port,
    output wire                    sync_pick_one_step,
    output wire                    fu_pick_valid,
    output wire [ DOM_INDEX_W-1:0] fu_pick_dom,
    output wire [PORT_INDEX_W-1:0] fu_pick_port,

    output wire [NUM_DOMAINS*`ATW_RATE_W-1:0] rate_ratio
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NDP = NUM_DOMAINS * NUM_PORTS;
    localparam PW = PORT_INDEX_W;
    localparam DIW = DOM_INDEX_W;
    localparam DPW = DP_INDEX_W;
    localparam RTW = `ATW_RATE_W;
    localparam PTRW = DPW + 1;

    // Relay state per domain and port
    localparam [1:0] DP_IDLE = 2'd0;
    localparam [1:0] DP_SYNC_DUE = 2'd1;
    localparam [1:0] DP_WAIT_REC = 2'd2;
    localparam [1:0] DP_REC_IN = 2'd3;

    // Entries per domain and port, index d * NP + p
    reg [     1:0] dp_state_reg         [0:NDP-1];
    reg [     1:0] dp_state_next        [0:NDP-1];
    reg [ NDP-1:0] dp_gm_reg;
    reg [ NDP-1:0] dp_gm_next;
    reg [    15:0] dp_seq_reg           [0:NDP-1];
    reg [    15:0] dp_seq_next          [0:NDP-1];
    reg [     3:0] dp_slot_reg          [0:NDP-1];
    reg [     3:0] dp_slot_next         [0:NDP-1];

    // Upstream context per domain
    reg [  ND-1:0] ready_reg;
    reg [  ND-1:0] ready_next;
    reg [ RTW-1:0] rate_reg             [ 0:ND-1];
    reg [ RTW-1:0] rate_next            [ 0:ND-1];

    // Work picks and their round-robin pointers
    reg [PTRW-1:0] sync_ptr_reg;
    reg [PTRW-1:0] sync_ptr_next;
    reg [PTRW-1:0] fu_ptr_reg;
    reg [PTRW-1:0] fu_ptr_next;
    reg            sync_pick_valid_reg;
    reg            sync_pick_valid_next;
    reg [ DIW-1:0] sync_pick_dom_reg;
    reg [ DIW-1:0] sync_pick_dom_next;
    reg [  PW-1:0] sync_pick_port_reg;
    reg [  PW-1:0] sync_pick_port_next;
    reg            sync_pick_one_reg;
    reg            sync_pick_one_next;
    reg            fu_pick_valid_reg;
    reg            fu_pick_valid_next;
    reg [ DIW-1:0] fu_pick_dom_reg;
    reg [ DIW-1:0] fu_pick_dom_next;
    reg [  PW-1:0] fu_pick_port_reg;
    reg [  PW-1:0] fu_pick_port_next;

    // Apply commands and resets to the entries
    always @(*) begin : entry_next
        integer d;
        integer p;
        /* verilator lint_off UNUSEDSIGNAL */
        integer k;
        /* verilator lint_on UNUSEDSIGNAL */

        dp_gm_next = dp_gm_reg;
        for (k = 0; k < NDP; k = k + 1) begin
            dp_state_next[k] = dp_state_reg[k];
            dp_seq_next[k]   = dp_seq_reg[k];
            dp_slot_next[k]  = dp_slot_reg[k];
        end

        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                k = d * NP + p;

                // Post Syncs of a domain, a relay post idles the other relay entries
                if (cmd_post && ({{(32 - DIW) {1'b0}}, cmd_dom} == d)) begin
                    if (cmd_post_mask[p]) begin
                        dp_state_next[k] = DP_SYNC_DUE;
                        dp_gm_next[k]    = cmd_post_gm;
                    end else if (!cmd_post_gm && !dp_gm_reg[k]) begin
                        dp_state_next[k] = DP_IDLE;
                    end
                end

                if ({{(32 - DPW) {1'b0}}, cmd_dp} == k) begin
                    if (cmd_sync_sent) begin
                        dp_state_next[k] = cmd_sync_one_step ? DP_IDLE : DP_WAIT_REC;
                        dp_seq_next[k]   = dp_seq_reg[k] + 16'd1;
                        dp_slot_next[k]  = dp_slot_reg[k] + 4'd1;
                    end
                    if (cmd_rec_in) begin
                        dp_state_next[k] = DP_REC_IN;
                    end
                    if (cmd_fu_sent) begin
                        dp_state_next[k] = DP_IDLE;
                    end
                end

                if (port_rst[p] || dom_rst[d]) begin
                    dp_state_next[k] = DP_IDLE;
                end
            end
        end
    end

    // Publish or clear the upstream context
    always @(*) begin : context_next
        integer d;

        ready_next = ready_reg;
        for (d = 0; d < ND; d = d + 1) begin
            rate_next[d] = rate_reg[d];

            if ({{(32 - DIW) {1'b0}}, cmd_dom} == d) begin
                if (cmd_context_clear) begin
                    ready_next[d] = 1'b0;
                end
                if (cmd_publish) begin
                    ready_next[d] = 1'b1;
                    rate_next[d]  = pub_rate;
                end
            end

            if (dom_rst[d]) begin
                ready_next[d] = 1'b0;
                rate_next[d]  = {RTW{1'b0}};
            end
        end
    end

    // Serve entries round robin, starting after the last one served
    always @(*) begin : pointer_next
        sync_ptr_next = sync_ptr_reg;
        fu_ptr_next   = fu_ptr_reg;
        if (cmd_sync_sent) begin
            sync_ptr_next = {1'b0, cmd_dp} + 1'b1;
        end
        if (cmd_fu_sent) begin
            fu_ptr_next = {1'b0, cmd_dp} + 1'b1;
        end
    end

    // Pick on the next state, so that an entry served in this cycle is never picked again
    always @(*) begin : pick_next
        integer d;
        integer p;
        integer k;
        reg     sync_want;
        reg     fu_want;
        reg     sync_high;
        reg     fu_high;

        sync_pick_valid_next = 1'b0;
        sync_pick_dom_next   = {DIW{1'b0}};
        sync_pick_port_next  = {PW{1'b0}};
        sync_pick_one_next   = 1'b0;
        fu_pick_valid_next   = 1'b0;
        fu_pick_dom_next     = {DIW{1'b0}};
        fu_pick_port_next    = {PW{1'b0}};
        sync_high            = 1'b0;
        fu_high              = 1'b0;

        // Lowest wanted entry at or after the pointer, else the lowest one
        for (d = ND - 1; d >= 0; d = d - 1) begin
            for (p = NP - 1; p >= 0; p = p - 1) begin
                k = d * NP + p;

                // A one-step relay Sync also waits for the upstream context
                sync_want = (dp_state_next[k] == DP_SYNC_DUE) && !sync_busy_next[p]
                         && (!one_step_oper[k] || dp_gm_next[k] || ready_next[d]);
                fu_want   = (dp_state_next[k] == DP_REC_IN) && !fu_busy_next[p]
                         && (dp_gm_next[k] || ready_next[d]);

                if (sync_want && (!sync_high || ({{(32 - PTRW) {1'b0}}, sync_ptr_next} <= k))) begin
                    sync_high            = ({{(32 - PTRW) {1'b0}}, sync_ptr_next} <= k);
                    sync_pick_valid_next = 1'b1;
                    sync_pick_dom_next   = d[DIW-1:0];
                    sync_pick_port_next  = p[PW-1:0];
                    sync_pick_one_next   = one_step_oper[k];
                end

                if (fu_want && (!fu_high || ({{(32 - PTRW) {1'b0}}, fu_ptr_next} <= k))) begin
                    fu_high            = ({{(32 - PTRW) {1'b0}}, fu_ptr_next} <= k);
                    fu_pick_valid_next = 1'b1;
                    fu_pick_dom_next   = d[DIW-1:0];
                    fu_pick_port_next  = p[PW-1:0];
                end
            end
        end
    end

    always @(posedge clk) begin : relay_regs
        integer d;
        /* verilator lint_off UNUSEDSIGNAL */
        integer k;
        /* verilator lint_on UNUSEDSIGNAL */

        if (!rst_n) begin
            dp_gm_reg           <= {NDP{1'b0}};
            ready_reg           <= {ND{1'b0}};
            sync_ptr_reg        <= {PTRW{1'b0}};
            fu_ptr_reg          <= {PTRW{1'b0}};
            sync_pick_valid_reg <= 1'b0;
            sync_pick_dom_reg   <= {DIW{1'b0}};
            sync_pick_port_reg  <= {PW{1'b0}};
            sync_pick_one_reg   <= 1'b0;
            fu_pick_valid_reg   <= 1'b0;
            fu_pick_dom_reg     <= {DIW{1'b0}};
            fu_pick_port_reg    <= {PW{1'b0}};
            for (k = 0; k < NDP; k = k + 1) begin
                dp_state_reg[k] <= DP_IDLE;
                dp_seq_reg[k]   <= 16'd0;
                dp_slot_reg[k]  <= 4'd0;
            end
            for (d = 0; d < ND; d = d + 1) begin
                rate_reg[d] <= {RTW{1'b0}};
            end
        end else begin
            dp_gm_reg           <= dp_gm_next;
            ready_reg           <= ready_next;
            sync_ptr_reg        <= sync_ptr_next;
            fu_ptr_reg          <= fu_ptr_next;
            sync_pick_valid_reg <= sync_pick_valid_next;
            sync_pick_dom_reg   <= sync_pick_dom_next;
            sync_pick_port_reg  <= sync_pick_port_next;
            sync_pick_one_reg   <= sync_pick_one_next;
            fu_pick_valid_reg   <= fu_pick_valid_next;
            fu_pick_dom_reg     <= fu_pick_dom_next;
            fu_pick_port_reg    <= fu_pick_port_next;
            for (k = 0; k < NDP; k = k + 1) begin
                dp_state_reg[k] <= dp_state_next[k];
                dp_seq_reg[k]   <= dp_seq_next[k];
                dp_slot_reg[k]  <= dp_slot_next[k];
            end
            for (d = 0; d < ND; d = d + 1) begin
                rate_reg[d] <= rate_next[d];
            end
        end
    end

    // Read ports
    assign rd_state           = dp_state_reg[rd_dp];
    assign rd_gm              = dp_gm_reg[rd_dp];
    assign rd_seq             = dp_seq_reg[rd_dp];
    assign rd_slot            = dp_slot_reg[rd_dp];
    assign rd_context_ready   = ready_reg[rd_dom];
    assign rd_rate            = rate_reg[rd_dom];

    assign sync_pick_valid    = sync_pick_valid_reg;
    assign sync_pick_dom      = sync_pick_dom_reg;
    assign sync_pick_port     = sync_pick_port_reg;
    assign sync_pick_one_step = sync_pick_one_reg;
    assign fu_pick_valid      = fu_pick_valid_reg;
    assign fu_pick_dom        = fu_pick_dom_reg;
    assign fu_pick_port       = fu_pick_port_reg;

    genvar g;
    generate
        for (g = 0; g < ND; g = g + 1) begin : g_rate
            assign rate_ratio[g*RTW+:RTW] = rate_reg[g];
        end
    endgenerate

endmodule
