// BMCA data-set comparison

`include "atw_defs.vh"

module atw_bmca_cmp #(
    parameter NUM_PORTS   = 4,
    parameter NUM_DOMAINS = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [  NUM_PORTS-1:0] port_rst,
    input wire [NUM_DOMAINS-1:0] dom_rst,

    // Own data per domain
    input wire [                     `ATW_CLKID_W-1:0] cfg_clock_id,
    input wire [                  NUM_DOMAINS*112-1:0] own_system,
    input wire [                      NUM_DOMAINS-1:0] cfg_auto,
    input wire [            NUM_DOMAINS*NUM_PORTS-1:0] port_enable,
    input wire [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] role,
    input wire [                   NUM_DOMAINS*32-1:0] cfg_ann_timeout,

    // Packet timing signal fail
    input wire [NUM_DOMAINS-1:0] sync_loss,
    input wire [NUM_DOMAINS-1:0] servo_unusable,

    // Received vectors {synchronizationUncertain, systemIdentity, stepsRemoved, sourcePortIdentity}
    input wire         store_valid,
    input wire [  7:0] store_entry,
    input wire [208:0] store_vector,
    input wire         clear_valid,
    input wire [  7:0] clear_entry,

    // Roles and grandmaster choice from the last complete sweep
    output reg  [NUM_DOMAINS*NUM_PORTS*`ATW_ROLE_W-1:0] auto_role,
    output reg  [                      NUM_DOMAINS-1:0] auto_gm,
    output wire [            NUM_DOMAINS*NUM_PORTS-1:0] stored,
    output reg  [            NUM_DOMAINS*NUM_PORTS-1:0] demote
);

    localparam NP = NUM_PORTS;
    localparam ND = NUM_DOMAINS;
    localparam NE = ND * NP;
    localparam PW = `ATW_PORT_W;
    localparam DMW = `ATW_DOM_W;
    localparam RW = `ATW_ROLE_W;
    localparam VW = 208;
    localparam SYS_W = 112;
    localparam CW = VW + PW;
    localparam KW = CW + 2;
    localparam GM_LSB = CW - SYS_W;
    localparam ENTRY_W = (NE > 1) ? $clog2(NE) : 1;
    localparam BEST_W = SYS_W + 16 + PW;
    localparam READ_W = DMW + PW;
    localparam [READ_W-1:0] NP_READ = NP[READ_W-1:0];
    localparam integer LAST_PORT_INDEX = NP - 1;
    localparam integer LAST_DOM_INDEX = ND - 1;
    localparam [PW-1:0] LAST_PORT = LAST_PORT_INDEX[PW-1:0];
    localparam [DMW-1:0] LAST_DOM = LAST_DOM_INDEX[DMW-1:0];

    integer                 d;
    integer                 p;
    integer                 e;
    integer                 index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer                 a;
    /* verilator lint_on UNUSEDSIGNAL */

    // Stored vector per domain and port
    reg     [       NE-1:0] stored_reg;
    reg     [       NE-1:0] stored_next;
    wire    [         VW:0] ram_rdata;
    reg                     ram_en;
    reg                     ram_we;
    reg     [  ENTRY_W-1:0] ram_addr;

    // Sweep pointer and the entry whose read is returning
    reg     [      DMW-1:0] sweep_dom_reg;
    reg     [      DMW-1:0] sweep_dom_next;
    reg     [       PW-1:0] sweep_port_reg;
    reg     [       PW-1:0] sweep_port_next;
    reg                     read_valid_reg;
    reg     [      DMW-1:0] read_dom_reg;
    reg     [       PW-1:0] read_port_reg;

    // Running best of the domain being swept, and the best of each domain from its last sweep
    reg                     run_valid_reg;
    reg                     run_valid_next;
    reg     [       KW-1:0] run_best_reg;
    reg     [       KW-1:0] run_best_next;
    reg     [       ND-1:0] best_other_reg;
    reg     [       ND-1:0] best_other_next;
    reg     [ND*BEST_W-1:0] best_reg;
    reg     [ND*BEST_W-1:0] best_next;
    reg     [    NE*RW-1:0] auto_role_next;
    reg     [       ND-1:0] auto_gm_next;
    reg     [       ND-1:0] gm_change;

    // Demotion by the timing signal fail flags
    wire    [       ND-1:0] ptsf = sync_loss | servo_unusable;
    reg     [       ND-1:0] ptsf_prev_reg;
    reg     [       ND-1:0] ptsf_rise;
    reg     [       ND-1:0] ptsf_excused;
    reg     [       ND-1:0] new_gm_reg;
    reg     [       ND-1:0] new_gm_next;
    reg     [    ND*32-1:0] excuse_left_reg;
    reg     [    ND*32-1:0] excuse_left_next;
    reg     [         31:0] excuse_left;
    reg     [         31:0] excuse_limit;
    reg     [       NE-1:0] demote_next;
    reg     [       NE-1:0] demote_left_reg;
    reg     [       NE-1:0] demote_left_next;

    // Entry whose vector is returning
    reg     [   READ_W-1:0] read_entry;
    reg                     read_demote;
    reg                     read_stored;
    reg                     read_enable;
    reg     [    SYS_W-1:0] read_own;
    reg     [   BEST_W-1:0] read_best;
    reg                     read_best_other;
    reg                     read_dom_rst;
    reg     [       RW-1:0] read_role;

    // Comparison of the returning entry
    reg     [       KW-1:0] candidate;
    reg     [       VW-1:0] master_vector;
    reg     [    SYS_W-1:0] gm_system;
    reg     [         15:0] gm_steps;
    reg     [         15:0] port_number;
    reg                     cand_valid;
    reg                     run_take;
    reg     [       KW-1:0] run_result;
    reg                     run_result_valid;
    reg                     cand_other;
    reg                     run_other;
    reg                     cand_new_gm;
    reg                     run_new_gm;
    reg                     close_other;
    reg                     close_new_gm;

    assign stored = stored_reg;

    // Keep the vectors in SRAM at every size, because at the default size
    // their 3,344 bits fall below the wrapper threshold and would be flops
    atw_ram_1p #(
        .WIDTH      (VW + 1),
        .DEPTH      (NE),
        .FORCE_MACRO(1)
    ) u_vectors (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(store_vector),
        .rdata(ram_rdata)
    );

    // Writes win the RAM, the sweep reads otherwise
    always @(*) begin
        ram_en   = 1'b1;
        a        = 0;
        ram_we   = store_valid;
        ram_addr = store_valid ? store_entry[ENTRY_W-1:0] : {ENTRY_W{1'b0}};
        if (!store_valid) begin
            for (d = 0; d < ND; d = d + 1) begin
                for (p = 0; p < NP; p = p + 1) begin
                    if ((sweep_dom_reg == d[DMW-1:0]) && (sweep_port_reg == p[PW-1:0])) begin
                        a        = d * NP + p;
                        ram_addr = a[ENTRY_W-1:0];
                    end
                end
            end
        end
    end

    // Advance the sweep on every read
    always @(*) begin
        sweep_dom_next  = sweep_dom_reg;
        sweep_port_next = sweep_port_reg;
        if (!store_valid) begin
            if (sweep_port_reg == LAST_PORT) begin
                sweep_port_next = {PW{1'b0}};
                sweep_dom_next  = (sweep_dom_reg == LAST_DOM) ? {DMW{1'b0}} : sweep_dom_reg + 1'b1;
            end else begin
                sweep_port_next = sweep_port_reg + 1'b1;
            end
        end
    end

    // Valid bits of the stored vectors
    always @(*) begin
        stored_next = stored_reg;
        if (clear_valid && ({24'd0, clear_entry} < NE)) begin
            stored_next[clear_entry[ENTRY_W-1:0]] = 1'b0;
        end
        if (store_valid && ({24'd0, store_entry} < NE)) begin
            stored_next[store_entry[ENTRY_W-1:0]] = 1'b1;
        end
        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                if (port_rst[p] || dom_rst[d]) begin
                    stored_next[d*NP+p] = 1'b0;
                end
            end
        end
    end

    // Read the domain and entry whose vector is returning
    always @(*) begin
        read_entry      = {{PW{1'b0}}, read_dom_reg} * NP_READ + {{DMW{1'b0}}, read_port_reg};
        read_demote     = 1'b0;
        read_stored     = 1'b0;
        read_enable     = 1'b0;
        read_own        = {SYS_W{1'b0}};
        read_best       = {BEST_W{1'b0}};
        read_best_other = 1'b0;
        read_dom_rst    = 1'b0;
        for (e = 0; e < NE; e = e + 1) begin
            if (read_entry == e[READ_W-1:0]) begin
                read_demote = demote[e];
                read_stored = stored_reg[e];
                read_enable = port_enable[e];
            end
        end
        for (d = 0; d < ND; d = d + 1) begin
            if (read_dom_reg == d[DMW-1:0]) begin
                read_own        = own_system[d*SYS_W+:SYS_W];
                read_best       = best_reg[d*BEST_W+:BEST_W];
                read_best_other = best_other_reg[d];
                read_dom_rst    = dom_rst[d];
            end
        end
    end

    // Rank the returning entry against the running best of its domain and the vector sent on its port
    always @(*) begin
        best_other_next = best_other_reg;
        best_next       = best_reg;
        auto_role_next  = auto_role;
        auto_gm_next    = auto_gm;
        gm_change       = {ND{1'b0}};
        read_role       = `ATW_ROLE_MASTER;

        // A demoted port, then one whose grandmaster is uncertain, loses to any other
        candidate       = {read_demote, ram_rdata, read_port_reg};
        cand_valid      = read_stored && read_enable;

        // Vector this instance sends on the port
        gm_system       = read_best_other ? read_best[BEST_W-1-:SYS_W] : read_own;
        gm_steps        = read_best_other ? (read_best[PW+:16] + 16'd1) : 16'd0;
        port_number     = {{(16 - PW) {1'b0}}, read_port_reg} + 16'd1;
        master_vector   = {gm_system, gm_steps, cfg_clock_id, port_number};

        if (!read_enable) begin
            read_role = `ATW_ROLE_DISABLED;
        end else if (read_best_other && (read_best[PW-1:0] == read_port_reg)) begin
            read_role = `ATW_ROLE_SLAVE;
        end else if (cand_valid && (ram_rdata[VW-1:0] < master_vector)) begin
            read_role = `ATW_ROLE_PASSIVE;
        end

        // Keep the best vector of the sweep
        run_take         = cand_valid && (!run_valid_reg || (candidate < run_best_reg));
        run_result       = run_take ? candidate : run_best_reg;
        run_result_valid = run_take || run_valid_reg;
        run_valid_next   = run_valid_reg;
        run_best_next    = run_best_reg;
        if (read_valid_reg) begin
            run_valid_next = run_result_valid;
            run_best_next  = run_result;
        end

        // Close the sweep of the domain after its last port. Both possible results are compared with
        // the own system identity and the recorded grandmaster at once, to keep these comparisons
        // off the path through the ranking.
        cand_other   = candidate[CW-1-:SYS_W] < read_own;
        run_other    = run_best_reg[CW-1-:SYS_W] < read_own;
        cand_new_gm  = candidate[GM_LSB+:64] != read_best[BEST_W-SYS_W+:64];
        run_new_gm   = run_best_reg[GM_LSB+:64] != read_best[BEST_W-SYS_W+:64];
        close_other  = run_take ? cand_other : (run_valid_reg && run_other);
        close_new_gm = run_take ? cand_new_gm : run_new_gm;
        if (read_valid_reg && (read_port_reg == LAST_PORT)) begin
            run_valid_next = 1'b0;
        end

        // Write the role and the closing result back to the entry and the domain
        for (e = 0; e < NE; e = e + 1) begin
            if (read_valid_reg && (read_entry == e[READ_W-1:0])) begin
                auto_role_next[e*RW+:RW] = read_role;
            end
        end
        for (d = 0; d < ND; d = d + 1) begin
            if (read_valid_reg && (read_dom_reg == d[DMW-1:0]) && (read_port_reg == LAST_PORT)) begin
                best_next[d*BEST_W+:BEST_W] = {run_result[CW-1-:SYS_W+16], run_result[PW-1:0]};
                best_other_next[d]          = close_other;
                auto_gm_next[d]             = !close_other;
                // Note a move to another grandmaster
                gm_change[d]                = close_other && (!read_best_other || close_new_gm);
            end
        end

        // A domain reset forgets the choice. The sweep ends one domain before it starts the next,
        // so only the domain being read can hold a running best.
        if (read_dom_rst) begin
            run_valid_next = 1'b0;
        end
        for (d = 0; d < ND; d = d + 1) begin
            if (dom_rst[d]) begin
                best_other_next[d] = 1'b0;
                auto_gm_next[d]    = 1'b1;
            end
        end

        // Disable every entry whose port or domain is in reset. A reset shorter than a sweep
        // would otherwise leave the role of an unvisited entry in force after it ends.
        for (d = 0; d < ND; d = d + 1) begin
            for (p = 0; p < NP; p = p + 1) begin
                if (port_rst[p] || dom_rst[d]) begin
                    auto_role_next[(d*NP+p)*RW+:RW] = `ATW_ROLE_DISABLED;
                end
            end
        end
    end

    // Demote the slave port of a domain whose timing signal fails. The port is restored only
    // once it has left the slave role and is chosen again with a good signal, so a short
    // failure still moves the domain to another source.
    always @(*) begin
        demote_next      = demote;
        demote_left_next = demote_left_reg;
        new_gm_next      = new_gm_reg;
        excuse_left_next = excuse_left_reg;
        excuse_left      = 32'd0;
        excuse_limit     = 32'd0;
        ptsf_rise        = ptsf & ~ptsf_prev_reg;
        index            = 0;

        for (d = 0; d < ND; d = d + 1) begin
            // Excuse the first PTSF-unusable after the grandmasterIdentity changes, because a locked
            // servo raises it when it meets the time of the new grandmaster.
            ptsf_excused[d] = ptsf_rise[d] && new_gm_reg[d] && !sync_loss[d];

            // End the excuse ANN_RECEIPT_TIMEOUT cycles after the change. A servo that was not
            // locked raises no flag then, and its first real PTSF-unusable must still demote.
            excuse_left     = excuse_left_reg[d*32+:32];
            excuse_limit    = cfg_ann_timeout[d*32+:32];
            if (excuse_left > excuse_limit) begin
                excuse_left_next[d*32+:32] = excuse_limit;
            end else if (excuse_left != 32'd0) begin
                excuse_left_next[d*32+:32] = excuse_left - 32'd1;
            end else begin
                new_gm_next[d] = 1'b0;
            end

            if (dom_rst[d] || !cfg_auto[d] || ptsf_rise[d]) begin
                new_gm_next[d] = 1'b0;
            end
            if (gm_change[d] && cfg_auto[d] && !dom_rst[d]) begin
                new_gm_next[d]             = 1'b1;
                excuse_left_next[d*32+:32] = excuse_limit;
            end

            for (p = 0; p < NP; p = p + 1) begin
                index = d * NP + p;
                if (port_rst[p] || dom_rst[d] || !cfg_auto[d] || !stored_reg[index]) begin
                    demote_next[index]      = 1'b0;
                    demote_left_next[index] = 1'b0;
                end else if (role[index*RW+:RW] != `ATW_ROLE_SLAVE) begin
                    demote_left_next[index] = demote[index];
                end else if (ptsf_rise[d] && !ptsf_excused[d]) begin
                    demote_next[index]      = 1'b1;
                    demote_left_next[index] = 1'b0;
                end else if (!ptsf[d] && demote_left_reg[index]) begin
                    demote_next[index]      = 1'b0;
                    demote_left_next[index] = 1'b0;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            stored_reg      <= {NE{1'b0}};
            sweep_dom_reg   <= {DMW{1'b0}};
            sweep_port_reg  <= {PW{1'b0}};
            read_valid_reg  <= 1'b0;
            read_dom_reg    <= {DMW{1'b0}};
            read_port_reg   <= {PW{1'b0}};
            run_valid_reg   <= 1'b0;
            run_best_reg    <= {KW{1'b0}};
            best_other_reg  <= {ND{1'b0}};
            best_reg        <= {ND * BEST_W{1'b0}};
            auto_role       <= {NE * RW{1'b0}};
            auto_gm         <= {ND{1'b1}};
            ptsf_prev_reg   <= {ND{1'b0}};
            new_gm_reg      <= {ND{1'b0}};
            excuse_left_reg <= {ND * 32{1'b0}};
            demote          <= {NE{1'b0}};
            demote_left_reg <= {NE{1'b0}};
        end else begin
            stored_reg      <= stored_next;
            sweep_dom_reg   <= sweep_dom_next;
            sweep_port_reg  <= sweep_port_next;
            read_valid_reg  <= !store_valid;
            read_dom_reg    <= sweep_dom_reg;
            read_port_reg   <= sweep_port_reg;
            run_valid_reg   <= run_valid_next;
            run_best_reg    <= run_best_next;
            best_other_reg  <= best_other_next;
            best_reg        <= best_next;
            auto_role       <= auto_role_next;
            auto_gm         <= auto_gm_next;
            ptsf_prev_reg   <= ptsf;
            new_gm_reg      <= new_gm_next;
            excuse_left_reg <= excuse_left_next;
            demote          <= demote_next;
            demote_left_reg <= demote_left_next;
        end
    end

endmodule
