// APB and register bus checker

module atw_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0]  s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        reg_valid,
    input logic        reg_write,
    input logic [31:0] unit_valid,
    input logic [63:0] cfg_clock_id,
    input logic        cfg_clock_id_set
);

    default clocking cb @(posedge clk);
    endclocking

    default disable iff (!rst_n);

    wire access = s_apb_psel && s_apb_penable;

    // Responses only in the access phase
    assert property (s_apb_pready |-> access)
        else $error("atw_regs: PREADY outside an access phase");
    assert property (s_apb_pslverr |-> s_apb_pready)
        else $error("atw_regs: PSLVERR without PREADY");

    // Requester holds the transfer until it completes
    assert property (access && !s_apb_pready |=> access && $stable(s_apb_paddr) && $stable(s_apb_pwrite))
        else $error("atw_regs: address or direction changed during the access phase");
    assert property (access && !s_apb_pready && s_apb_pwrite |=> $stable(s_apb_pwdata) && $stable(s_apb_pstrb))
        else $error("atw_regs: write data changed during the access phase");
    assert property (s_apb_psel && !s_apb_penable |=> s_apb_penable)
        else $error("atw_regs: setup cycle not followed by the access phase");

    // Six access cycles, ready in the last
    assert property (s_apb_psel && !s_apb_penable |=> !s_apb_pready [*5] ##1 s_apb_pready)
        else $error("atw_regs: access did not take exactly six cycles");

    // Every access phase ends, also one whose setup met a core reset
    assert property (access |-> ##[0:6] s_apb_pready)
        else $error("atw_regs: access phase not answered within six cycles");

    // One bus pulse per accepted access, none for a partial write
    assert property (reg_valid |=> !reg_valid)
        else $error("atw_regs: reg_valid longer than one cycle");
    assert property (reg_valid |-> $past(rst_n && s_apb_psel && !s_apb_penable && !(s_apb_pwrite && s_apb_pstrb != 4'hF)))
        else $error("atw_regs: reg_valid without an accepted setup cycle");
    assert property (s_apb_psel && !s_apb_penable && !(s_apb_pwrite && s_apb_pstrb != 4'hF) |=> reg_valid && reg_write == $past(s_apb_pwrite))
        else $error("atw_regs: access not issued on the register bus");
    assert property (s_apb_psel && !s_apb_penable && s_apb_pwrite && s_apb_pstrb != 4'hF |=> !reg_valid ##5 s_apb_pslverr)
        else $error("atw_regs: partial write reached the register bus or was accepted");

    // Each unit bus pulse follows the access by one cycle, in one window only
    assert property ($onehot0(unit_valid))
        else $error("atw_regs: two units addressed at once");
    assert property (|unit_valid |-> $past(reg_valid))
        else $error("atw_regs: unit bus pulse without an access");

    // Identity locked until the core reset
    assert property (cfg_clock_id_set |=> cfg_clock_id_set && $stable(cfg_clock_id))
        else $error("atw_regs: CLOCK_ID changed after it was set");

endmodule

bind atw_regs atw_regs_chk u_atw_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_pstrb     (s_apb_pstrb),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .reg_valid       (bus_valid_reg),
    .reg_write       (bus_write_reg),
    .unit_valid      (32'(unit_valid)),
    .cfg_clock_id    (cfg_clock_id),
    .cfg_clock_id_set(cfg_clock_id_set)
);
