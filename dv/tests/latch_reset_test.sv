// Register reset values after a core reset, latched read words included

localparam real LRS_LINK_NS = 70_000.0;

typedef struct {
  logic [15:0] addr;
  string name;
  logic [31:0] reset_value;
  bit poke;
  logic [31:0] poke_value;
} lrs_reg_t;

lrs_reg_t lrs_regs[$];
int lrs_reads;
int lrs_bad;

function automatic void lrs_add(logic [15:0] addr, string name, logic [31:0] reset_value, bit poke = 0,
                                logic [31:0] poke_value = 0);
  lrs_reg_t r;
  r.addr = addr;
  r.name = name;
  r.reset_value = reset_value;
  r.poke = poke;
  r.poke_value = poke_value;
  lrs_regs.push_back(r);
endfunction

// Every register with a reset value in the register tables, except the
// reset epochs, the FIFO heads that pop and the latched words read in
// their own order. Writable fields that leave the timestamps alone are
// given another value before the reset.
function automatic void lrs_list();
  lrs_regs.delete();

  // Global
  lrs_add(ID, "ID", `ATW_ID_VALUE);
  lrs_add(SCRATCH, "SCRATCH", 0, 1, 32'hC0DE_0001);
  lrs_add(IRQ_STATUS, "IRQ_STATUS", 0);
  lrs_add(IRQ_ENABLE, "IRQ_ENABLE", 0, 1, 32'h0000_0040);
  lrs_add(CLOCK_ID_LO, "CLOCK_ID_LO", 0);
  lrs_add(CLOCK_ID_HI, "CLOCK_ID_HI", 0);
  lrs_add(PORT_RESET, "PORT_RESET", 0);
  lrs_add(DOM_RESET, "DOM_RESET", 0);
  for (int d = 0; d < ND; d++) begin
    lrs_add(DOM_CFG(d), $sformatf("DOM_CFG(%0d)", d), dom_cfg_value(0, d), d > 0, dom_cfg_value(1, 40 + d, 2, 3));
  end

  // Clocks
  lrs_add(CLK_LOCAL_FRAC, "LOCAL_FRAC", 0);
  lrs_add(CLK_LOCAL_NS, "LOCAL_NS", 0);
  lrs_add(CLK_LOCAL_SEC_LO, "LOCAL_SEC_LO", 0);
  lrs_add(CLK_LOCAL_SEC_HI, "LOCAL_SEC_HI", 0);
  lrs_add(CLK_LOCAL_INC_NS, "LOCAL_INC_NS", 12);
  lrs_add(CLK_LOCAL_INC_FRAC, "LOCAL_INC_FRAC", 32'h8000_0000);
  for (int d = 0; d < ND; d++) begin
    lrs_add(TIME_FRAC(d), $sformatf("TIME_FRAC(%0d)", d), 0);
    lrs_add(TIME_NS(d), $sformatf("TIME_NS(%0d)", d), 0);
    lrs_add(TIME_SEC_LO(d), $sformatf("TIME_SEC_LO(%0d)", d), 0);
    lrs_add(TIME_SEC_HI(d), $sformatf("TIME_SEC_HI(%0d)", d), 0);
    lrs_add(INC_NS(d), $sformatf("INC_NS(%0d)", d), 12);
    lrs_add(INC_FRAC(d), $sformatf("INC_FRAC(%0d)", d), 32'h8000_0000);
    lrs_add(ADJ(d), $sformatf("ADJ(%0d)", d), 0);
    lrs_add(clk_dom(d, 'h1C), $sformatf("STEP_DROPPED(%0d)", d), 0);
    lrs_add(SET_FRAC(d), $sformatf("SET_FRAC(%0d)", d), 0, 1, 32'h1234_0000 + d);
    lrs_add(SET_NS(d), $sformatf("SET_NS(%0d)", d), 0, 1, 32'd500_000_000 + d);
    lrs_add(SET_SEC_LO(d), $sformatf("SET_SEC_LO(%0d)", d), 0, 1, 32'h0BAD_0000 + d);
    lrs_add(SET_SEC_HI(d), $sformatf("SET_SEC_HI(%0d)", d), 0, 1, 32'h0000_0100 + d);
    lrs_add(SLEW_RATE(d), $sformatf("SLEW_RATE(%0d)", d), 32'h0400_0000, 1, 32'h0100_0000);
    lrs_add(SLEW_AMOUNT(d), $sformatf("SLEW_AMOUNT(%0d)", d), 0);
    lrs_add(STEP_STATUS(d), $sformatf("STEP_STATUS(%0d)", d), 0);
  end

  // Servo
  for (int d = 0; d < ND; d++) begin
    lrs_add(SERVO_CFG(d), $sformatf("SERVO_CFG(%0d)", d), 32'h101, 1, 32'h300);
    lrs_add(SERVO_REG(d, 'h04), $sformatf("KP(%0d)", d), 32'h30000, 1, 32'h18000);
    lrs_add(SERVO_REG(d, 'h08), $sformatf("KI(%0d)", d), 32'h8000, 1, 32'h4000);
    lrs_add(SERVO_REG(d, 'h0C), $sformatf("STEP_THRESHOLD(%0d)", d), 1000, 1, 123_456);
    lrs_add(SERVO_REG(d, 'h10), $sformatf("FREQ_CLAMP(%0d)", d), 32'h100_0000, 1, 32'h80_0000);
    lrs_add(SERVO_REG(d, 'h14), $sformatf("LOCK_THRESHOLD(%0d)", d), 50, 1, 77);
    lrs_add(SERVO_REG(d, 'h18), $sformatf("OUTLIER_GATE(%0d)", d), 0, 1, 500);
    lrs_add(SERVO_REG(d, 'h1C), $sformatf("LIMITS(%0d)", d), 32'h0008_0008, 1, 32'h0003_0005);
    lrs_add(SERVO_STATUS(d), $sformatf("SERVO STATUS(%0d)", d), 0);
    lrs_add(SERVO_REG(d, 'h24), $sformatf("FREQ_ADJ(%0d)", d), 0);
    for (int k = 0; k < 4; k++) lrs_add(SERVO_REG(d, 'h30 + 4 * k), $sformatf("SERVO(%0d) counter %03h", d, 'h30 + 4 * k), 0);
  end
  lrs_add(SERVO('h100), "P_HOLD", 12000, 1, 5000);

  // Sync
  for (int d = 0; d < ND; d++) begin
    lrs_add(SYNC_CFG(d), $sformatf("SYNC_CFG(%0d)", d), 3, 1, 1);
    lrs_add(SYNC_INTERVAL(d), $sformatf("SYNC_INTERVAL(%0d)", d), 10_000_000, 1, 20_000 + d);
    lrs_add(SYNC_LOG_INTERVAL(d), $sformatf("SYNC_LOG_INTERVAL(%0d)", d), 32'hFD, 1, 32'hF3);
    lrs_add(SYNC_RECEIPT_TIMEOUT(d), $sformatf("SYNC_RECEIPT_TIMEOUT(%0d)", d), 30_000_000, 1, 60_000 + d);
    for (int k = 0; k < 10; k++) lrs_add(SYNC_REG(d, 'h10 + 4 * k), $sformatf("SYNC(%0d) counter %03h", d, 'h10 + 4 * k), 0);
    lrs_add(SYNC_RATE_RATIO(d), $sformatf("RATE_RATIO(%0d)", d), 0);
    lrs_add(SYNC_SLAVE_PORT(d), $sformatf("SLAVE_PORT(%0d)", d), 0);
    lrs_add(SYNC_REG(d, 'h48), $sformatf("LAST_SEQ(%0d)", d), 0);
    lrs_add(SYNC_ONE_STEP_OPER(d), $sformatf("ONE_STEP_OPER(%0d)", d), 0);
  end
  lrs_add(SYNC_ONE_STEP_CFG, "ONE_STEP_CFG", 0, 1, 32'h0000_0201);

  // BMCA
  for (int d = 0; d < ND; d++) begin
    lrs_add(BMCA_CFG(d), $sformatf("BMCA_CFG(%0d)", d), 0, 1, 32'h8);
    lrs_add(BMCA_REG(d, 'h04), $sformatf("PRIORITY(%0d)", d), 32'hF8F8, 1, 32'h7F80);
    lrs_add(BMCA_REG(d, 'h08), $sformatf("CLOCK_QUALITY(%0d)", d), 32'hF8FE_4100, 1, 32'h0621_4E5D);
    lrs_add(PORT_ROLE(d), $sformatf("PORT_ROLE(%0d)", d), 0, d > 0, 32'h0000_0003);
    lrs_add(ANN_INTERVAL(d), $sformatf("ANN_INTERVAL(%0d)", d), 80_000_000, 1, 90_000 + d);
    lrs_add(ANN_LOG_INTERVAL(d), $sformatf("ANN_LOG_INTERVAL(%0d)", d), 0, 1, 32'hF6);
    lrs_add(ANN_RECEIPT_TIMEOUT(d), $sformatf("ANN_RECEIPT_TIMEOUT(%0d)", d), 240_000_000, 1, 300_000 + d);
    lrs_add(BMCA_REG(d, 'h1C), $sformatf("STEPS_REMOVED_LIMIT(%0d)", d), 255, 1, 100);
    lrs_add(BMCA_REG(d, 'h20), $sformatf("TIME_SOURCE(%0d)", d), 32'h08A0_0025, 1, 32'h0020_0011);
    lrs_add(BMCA_REG(d, 'h24), $sformatf("SIG_INTERVAL(%0d)", d), 80_000_000, 1, 70_000 + d);
    lrs_add(BMCA_REG(d, 'h28), $sformatf("SIG_LOG_INTERVAL(%0d)", d), 0, 1, 32'hF6);
    lrs_add(ROLE_STATUS(d), $sformatf("ROLE_STATUS(%0d)", d), 0);
    lrs_add(GM_INFO(d), $sformatf("GM_INFO(%0d)", d), 0);
    lrs_add(BMCA_REG(d, 'h34), $sformatf("GM_QUALITY(%0d)", d), 0);
    lrs_add(BMCA_REG(d, 'h38), $sformatf("GM_ID_LO(%0d)", d), 0);
    lrs_add(BMCA_REG(d, 'h3C), $sformatf("GM_ID_HI(%0d)", d), 0);
    lrs_add(BMCA_REG(d, 'h40), $sformatf("GM_STEPS_REMOVED(%0d)", d), 0);
    lrs_add(BMCA_REG(d, 'h44), $sformatf("GM_TIME_SOURCE(%0d)", d), 0);
    lrs_add(NBR_STATUS(d), $sformatf("NBR_STATUS(%0d)", d), 0);
    lrs_add(SIG_RECEIPT_TIMEOUT(d), $sformatf("SIG_RECEIPT_TIMEOUT(%0d)", d), 720_000_000, 1, 800_000 + d);
    for (int k = 0; k < 8; k++) lrs_add(BMCA_REG(d, 'h60 + 4 * k), $sformatf("BMCA(%0d) counter %03h", d, 'h60 + 4 * k), 0);
  end

  // Peer delay
  lrs_add(PD_CFG, "PD_CFG", 1);
  lrs_add(PD_INTERVAL, "PD_INTERVAL", 80_000_000);
  lrs_add(PD_LOG_INTERVAL, "PD_LOG_INTERVAL", 0);
  lrs_add(PD_TIMEOUT, "PD_TIMEOUT", 40_000_000);
  lrs_add(PD_NRR_WINDOW, "PD_NRR_WINDOW", 4, 1, 6);
  lrs_add(PDELAY('h014), "ALLOWED_LOST", 9, 1, 5);
  lrs_add(PDELAY('h018), "MULTI_RESP_LIMIT", 3, 1, 7);
  lrs_add(PDELAY('h01C), "PD_PAUSE", 32'd4_000_000_000, 1, 32'd3_000_000);
  lrs_add(PD_DELAY_THRESH, "PD_DELAY_THRESH", 800);
  lrs_add(PD_GATE, "PD_GATE", 100, 1, 150);
  lrs_add(PD_GATE_LIMIT, "PD_GATE_LIMIT", 4, 1, 6);
  lrs_add(PD_SELECT, "PD_SELECT", 32'h100, 1, 32'h301);
  for (int p = 0; p < NP; p++) begin
    lrs_add(NRR(p), $sformatf("NRR(%0d)", p), 0);
    lrs_add(PD_STATUS(p), $sformatf("PD STATUS(%0d)", p), 0);
    for (int k = 0; k < 10; k++) lrs_add(PD_PORT(p, 'h10 + 4 * k), $sformatf("PD(%0d) counter %03h", p, 'h10 + 4 * k), 0);
    lrs_add(PD_PORT_CFG(p), $sformatf("PD PORT_CFG(%0d)", p), 0, p > 1, 1);
  end

  // Monitor
  lrs_add(MON('h000), "MON_CFG", 0, 1, 1);
  lrs_add(MON('h004), "MON_PRIMARY", 0, 1, 2);
  lrs_add(MON('h008), "MON_SECONDARY", 1, 1, 3);
  lrs_add(MON('h00C), "MON_THRESHOLD", 50, 1, 70);
  lrs_add(MON('h010), "MON_PERSIST", 8, 1, 3);
  lrs_add(MON('h014), "MON_PERIOD", 9766, 1, 5000);
  lrs_add(MON('h018), "MON_STATUS", 0);
  lrs_add(MON('h01C), "MON_DIFF", 0);
  lrs_add(MON('h020), "MON_FAULTS", 0);
  lrs_add(MON('h024), "MON_COMPARES", 0);
  lrs_add(MON('h030), "PPS_DOMAIN", 0, 1, 2);
  lrs_add(MON('h034), "PPS_AVG", 0, 1, 3);
  lrs_add(MON('h038), "PPS_OFFSET", 0);
  lrs_add(MON('h03C), "PPS_LAST", 0);
  lrs_add(MON('h040), "PPS_EDGES", 0);
  lrs_add(MON('h044), "PPS_AVERAGES", 0);

  // Timing I/O
  for (int k = 0; k < 4; k++) begin
    lrs_add(IO('h000 + 'h20 * k), $sformatf("OUT_CFG(%0d)", k), 0, 1, 32'h3);
    lrs_add(IO('h004 + 'h20 * k), $sformatf("OUT_START_NS(%0d)", k), 0, 1, 250_000 + k);
    lrs_add(IO('h008 + 'h20 * k), $sformatf("OUT_START_LO(%0d)", k), 0, 1, 7 + k);
    lrs_add(IO('h00C + 'h20 * k), $sformatf("OUT_START_HI(%0d)", k), 0, 1, 1);
    lrs_add(IO('h010 + 'h20 * k), $sformatf("OUT_PERIOD_LO(%0d)", k), 1_000_000_000, 1, 2_000_000);
    lrs_add(IO('h014 + 'h20 * k), $sformatf("OUT_PERIOD_HI(%0d)", k), 0, 1, 1);
    lrs_add(IO('h018 + 'h20 * k), $sformatf("OUT_WIDTH(%0d)", k), 100_000_000, 1, 1_000_000);
    lrs_add(IO('h01C + 'h20 * k), $sformatf("OUT_STATUS(%0d)", k), 0);
    lrs_add(IO('h080 + 4 * k), $sformatf("EVENT_CFG(%0d)", k), 0, k > 0, 32'h0005_0003);
  end
  lrs_add(IO('h0A4), "EVENT_LEVEL", 0);
  lrs_add(IO('h0A8), "EVENT_DROPS", 0);
  lrs_add(IO('h0AC), "REALIGNS", 0);
  for (int p = 0; p < NP; p++) begin
    lrs_add(IO('h100 + 'h20 * p), $sformatf("GATE_CFG(%0d)", p), 0, 1, 32'h5);
    lrs_add(IO('h104 + 'h20 * p), $sformatf("GATE_BASE_NS(%0d)", p), 0, 1, 125_000 + p);
    lrs_add(IO('h108 + 'h20 * p), $sformatf("GATE_BASE_LO(%0d)", p), 0, 1, 3 + p);
    lrs_add(IO('h10C + 'h20 * p), $sformatf("GATE_BASE_HI(%0d)", p), 0, 1, 2);
    lrs_add(IO('h110 + 'h20 * p), $sformatf("GATE_CYCLE(%0d)", p), 1_000_000_000, 1, 1_000_000);
    lrs_add(IO('h114 + 'h20 * p), $sformatf("GATE_STARTS(%0d)", p), 0);
    lrs_add(IO('h11C + 'h20 * p), $sformatf("GATE_STATUS(%0d)", p), 0);
  end

  // Ports
  for (int p = 0; p < NP; p++) begin
    for (int k = 0; k < 16; k++) lrs_add(PORT_RX(p, 4 * k), $sformatf("PORT(%0d) RX counter %03h", p, 4 * k), 0);
    lrs_add(PORT_TSU(p, 'h00), $sformatf("RX_LAT_1G(%0d)", p), 0);
    lrs_add(PORT_TSU(p, 'h04), $sformatf("RX_LAT_100M(%0d)", p), 0);
    lrs_add(PORT_TSU(p, 'h08), $sformatf("TX_LAT_1G(%0d)", p), 0);
    lrs_add(PORT_TSU(p, 'h0C), $sformatf("TX_LAT_100M(%0d)", p), 0);
    lrs_add(PORT_TSU(p, 'h10), $sformatf("ASYMMETRY(%0d)", p), 0);
    lrs_add(PORT_TSU(p, 'h34), $sformatf("SW_TS_LEVEL(%0d)", p), 0);
    for (int k = 0; k < 3; k++) lrs_add(PORT_TSU(p, 'h40 + 4 * k), $sformatf("PORT(%0d) TSU counter %03h", p, 'h140 + 4 * k), 0);
    lrs_add(PORT_TX(p, 'h00), $sformatf("TX_SRC_MAC_LO(%0d)", p), 0, p > 1, 32'h5E00_0100 + p);
    lrs_add(PORT_TX(p, 'h04), $sformatf("TX_SRC_MAC_HI(%0d)", p), 0, p > 1, 32'h0002);
    lrs_add(PORT_TX(p, 'h08), $sformatf("MAC_FAIR(%0d)", p), 4, 1, 2);
    lrs_add(PORT_TX(p, 'h0C), $sformatf("PD_RESP_SPACING(%0d)", p), 0, p > 1, 1000);
    for (int k = 0; k < 7; k++) lrs_add(PORT_TX(p, 'h20 + 4 * k), $sformatf("PORT(%0d) SENT(%0d)", p, k), 0);
    for (int k = 0; k < 5; k++) lrs_add(PORT_TX(p, 'h40 + 4 * k), $sformatf("PORT(%0d) TX counter %03h", p, 'h240 + 4 * k), 0);
    lrs_add(PORT_EDIT(p, 'h00), $sformatf("TC_CFG(%0d)", p), 0, 1, 2);
    for (int k = 0; k < 3; k++) lrs_add(PORT_EDIT(p, 'h10 + 4 * k), $sformatf("PORT(%0d) editor counter %03h", p, 'h310 + 4 * k), 0);
  end
endfunction

// Read one register and compare it with its reset value
task automatic lrs_expect(logic [15:0] addr, string name, logic [31:0] expected);
  logic [31:0] value;
  apb_read(0, addr, value);
  lrs_reads++;
  if (value !== expected) begin
    lrs_bad++;
    inst[0].error($sformatf("%s (%h) reads %h after the core reset, reset value %h", name, addr, value, expected));
  end
endtask

// Read a word before the reset, where the test needs it to hold a value
task automatic lrs_latched(logic [15:0] addr, string name, bit must_hold, output logic [31:0] value);
  apb_read(0, addr, value);
  $display("latch_reset: before the reset %-22s %h", name, value);
  if (must_hold && value == 0) inst[0].error($sformatf("%s holds no value before the reset, so its check shows nothing", name));
endtask

// Pulse event input k high for 12 cycles
task automatic lrs_event(int k);
  rel_after_tick();
  inst[0].vif.event_in[k] = 1'b1;
  rel_after_tick(12);
  inst[0].vif.event_in[k] = 1'b0;
  rel_after_tick(12);
endtask

task automatic test_latch_reset();
  logic [31:0] value;
  logic [31:0] samples;
  atw_link quiet;
  start_watchdog(1_500_000);
  hops = 1;
  lrs_reads = 0;
  lrs_bad = 0;
  lrs_list();

  // A long link on port 0, so that the meanLinkDelay has a high word
  build_line(1, 100.0);
  link[0].set_delay(LRS_LINK_NS, 0.0);
  gm.link_mean_ns = LRS_LINK_NS;
  gm.set_timescale(PTP_EPOCH_SEC + 48'($urandom_range(1000)), real'($urandom_range(999_999_999)));
  set_oscillator(inst[0].osc, 50.0, 0.0);
  inst[0].steps_allowed[0] = 100;
  power_up(1);
  configure(0);
  apb_write(0, PD_INTERVAL, 20_000);
  apb_write(0, PD_TIMEOUT, 15_000);
  apb_write(0, PD_DELAY_THRESH, 100_000);
  gm.run();
  partner.run();

  // Domain 1 loaded above 2^32 s, and two events on it, one popped
  $display("latch_reset: events on input 0 with domain 1 at 0x1234_89ABCDEF s");
  apb_write(0, SET_FRAC(1), 32'h8000_0000);
  apb_write(0, SET_NS(1), 32'd123_456_789);
  apb_write(0, SET_SEC_LO(1), 32'h89AB_CDEF);
  apb_write(0, SET_SEC_HI(1), 32'h0000_1234);
  apb_write(0, CMD(1), CMD_LOAD);
  apb_write(0, IO('h080), 32'h0000_0003);
  lrs_event(0);
  lrs_event(0);
  apb_read(0, IO('h090), value);
  $display("latch_reset: before the reset EVENT_INFO             %h", value);
  if (value[0] !== 1'b1) inst[0].error("EVENT_INFO shows no event before the reset");

  // Two software timestamps on port 1, one popped
  $display("latch_reset: two MAC frames with sw_req on port 1");
  for (int n = 0; n < 2; n++) begin
    atw_mac_frame f;
    f = inst[0].mac_data_frame(1, 200, n);
    f.sw_req = 1;
    f.sw_tag = 16'hA500 + 16'(n);
    inst[0].mac_send(1, f);
  end
  wait_mac_idle(0, 1, 200_000.0);
  rel_after_tick(200);
  apb_read(0, PORT_TSU(1, 'h20), value);
  $display("latch_reset: before the reset SW_TS_TAG(1)           %h", value);
  if (value[31] !== 1'b1) inst[0].error("SW_TS_TAG(1) shows no entry before the reset");

  // Servo samples of a pair with the domain half a second off, so that
  // LAST_OFFSET and MAX_TE have high words
  for (int n = 0; n < 60; n++) begin
    apb_read(0, SERVO_SAMPLES(0), samples);
    if (samples >= 3) break;
    wait_ns(SYNC_NS);
  end
  $display("latch_reset: %0d servo samples, APB step of domain 0 by -0.5 s", samples);
  apb_write(0, SET_FRAC(0), 0);
  apb_write(0, SET_NS(0), 32'd500_000_000);
  apb_write(0, SET_SEC_LO(0), 32'hFFFF_FFFF);
  apb_write(0, SET_SEC_HI(0), 32'h0000_FFFF);
  apb_read(0, SERVO_SAMPLES(0), samples);
  apb_write(0, CMD(0), CMD_STEP);
  for (int n = 0; n < 10; n++) begin
    apb_read(0, SERVO_SAMPLES(0), value);
    if (value != samples) break;
    wait_ns(SYNC_NS);
  end

  // Wait for the grandmaster information of an Announce on the slave port
  for (int n = 0; n < 30; n++) begin
    apb_read(0, GM_INFO(0), value);
    if (value[0]) break;
    wait_ns(0.1 * ANNOUNCE_NS);
  end

  // Latch every word whose low word was read, and show the values
  apb_write(0, CLK_SNAPSHOT, 1);
  lrs_latched(IO('h094), "EVENT_FRAC", 1, value);
  lrs_latched(IO('h098), "EVENT_NS", 1, value);
  lrs_latched(IO('h09C), "EVENT_SEC_LO", 1, value);
  lrs_latched(IO('h0A0), "EVENT_SEC_HI", 1, value);
  lrs_latched(IO('h0A4), "EVENT_LEVEL", 1, value);
  lrs_latched(PORT_TSU(1, 'h24), "SW_TS_FRAC(1)", 0, value);
  lrs_latched(PORT_TSU(1, 'h28), "SW_TS_NS(1)", 1, value);
  lrs_latched(PORT_TSU(1, 'h2C), "SW_TS_SEC_LO(1)", 0, value);
  lrs_latched(PORT_TSU(1, 'h30), "SW_TS_SEC_HI(1)", 0, value);
  lrs_latched(PORT_TSU(1, 'h34), "SW_TS_LEVEL(1)", 1, value);
  lrs_latched(SERVO_REG(0, 'h28), "LAST_OFFSET_LO(0)", 1, value);
  lrs_latched(SERVO_REG(0, 'h2C), "LAST_OFFSET_HI(0)", 1, value);
  lrs_latched(MEAN_LINK_DELAY_LO(0), "MEAN_LINK_DELAY_LO(0)", 1, value);
  lrs_latched(MEAN_LINK_DELAY_HI(0), "MEAN_LINK_DELAY_HI(0)", 1, value);
  lrs_latched(MAX_TE_LO(0), "MAX_TE_LO(0)", 1, value);
  lrs_latched(MAX_TE_HI(0), "MAX_TE_HI(0)", 1, value);
  lrs_latched(CLK_LOCAL_NS, "LOCAL_NS", 1, value);
  lrs_latched(TIME_SEC_LO(0), "TIME_SEC_LO(0)", 1, value);
  lrs_latched(STEP_STATUS(0), "STEP_STATUS(0)", 1, value);
  lrs_latched(GM_INFO(0), "GM_INFO(0)", 1, value);
  lrs_latched(SYNC_REG(0, 'h48), "LAST_SEQ(0)", 1, value);

  // Quiet the links, set the writable fields apart from their reset values
  gm.enabled = 0;
  quiet = new("quiet");
  for (int p = 0; p < NP; p++) inst[0].rx_wire[p] = quiet.up;
  rel_after_tick(3000);
  foreach (lrs_regs[k]) if (lrs_regs[k].poke) apb_write(0, lrs_regs[k].addr, lrs_regs[k].poke_value);

  // Core reset of two cycles
  $display("latch_reset: core reset");
  rel_after_tick();
  inst[0].set_reset(0);
  rel_after_tick(2);
  inst[0].set_reset(1);
  rel_after_tick(4);

  // Latched words before and after the reads that pop or latch them
  lrs_expect(IO('h094), "EVENT_FRAC", 0);
  lrs_expect(IO('h098), "EVENT_NS", 0);
  lrs_expect(IO('h09C), "EVENT_SEC_LO", 0);
  lrs_expect(IO('h0A0), "EVENT_SEC_HI", 0);
  lrs_expect(IO('h090), "EVENT_INFO", 0);
  lrs_expect(IO('h094), "EVENT_FRAC after EVENT_INFO", 0);
  lrs_expect(IO('h098), "EVENT_NS after EVENT_INFO", 0);
  lrs_expect(IO('h09C), "EVENT_SEC_LO after EVENT_INFO", 0);
  lrs_expect(IO('h0A0), "EVENT_SEC_HI after EVENT_INFO", 0);
  for (int p = 0; p < NP; p++) begin
    for (int pass = 0; pass < 2; pass++) begin
      string after;
      after = pass ? " after SW_TS_TAG" : "";
      lrs_expect(PORT_TSU(p, 'h24), $sformatf("SW_TS_FRAC(%0d)%s", p, after), 0);
      lrs_expect(PORT_TSU(p, 'h28), $sformatf("SW_TS_NS(%0d)%s", p, after), 0);
      lrs_expect(PORT_TSU(p, 'h2C), $sformatf("SW_TS_SEC_LO(%0d)%s", p, after), 0);
      lrs_expect(PORT_TSU(p, 'h30), $sformatf("SW_TS_SEC_HI(%0d)%s", p, after), 0);
      if (!pass) lrs_expect(PORT_TSU(p, 'h20), $sformatf("SW_TS_TAG(%0d)", p), 0);
    end
  end
  for (int d = 0; d < ND; d++) begin
    lrs_expect(SERVO_REG(d, 'h2C), $sformatf("LAST_OFFSET_HI(%0d)", d), 0);
    lrs_expect(SERVO_REG(d, 'h28), $sformatf("LAST_OFFSET_LO(%0d)", d), 0);
    lrs_expect(SERVO_REG(d, 'h2C), $sformatf("LAST_OFFSET_HI(%0d) after LAST_OFFSET_LO", d), 0);
    lrs_expect(MAX_TE_HI(d), $sformatf("MAX_TE_HI(%0d)", d), 0);
    lrs_expect(MAX_TE_LO(d), $sformatf("MAX_TE_LO(%0d)", d), 0);
    lrs_expect(MAX_TE_HI(d), $sformatf("MAX_TE_HI(%0d) after MAX_TE_LO", d), 0);
  end
  for (int p = 0; p < NP; p++) begin
    lrs_expect(MEAN_LINK_DELAY_HI(p), $sformatf("MEAN_LINK_DELAY_HI(%0d)", p), 0);
    lrs_expect(MEAN_LINK_DELAY_LO(p), $sformatf("MEAN_LINK_DELAY_LO(%0d)", p), 0);
    lrs_expect(MEAN_LINK_DELAY_HI(p), $sformatf("MEAN_LINK_DELAY_HI(%0d) after MEAN_LINK_DELAY_LO", p), 0);
  end
  $display("latch_reset: latched words, %0d of %0d reads away from the reset value", lrs_bad, lrs_reads);

  // Every other register of the tables
  foreach (lrs_regs[k]) lrs_expect(lrs_regs[k].addr, lrs_regs[k].name, lrs_regs[k].reset_value);
  $display("latch_reset: %0d registers read after the core reset, %0d away from the reset value", lrs_reads, lrs_bad);
  finish(1);
endtask
