// Register map helpers

`include "atw_defs.vh"

package atw_regs_pkg;

  // Global block
  localparam logic [15:0] ID          = `ATW_R_ID;
  localparam logic [15:0] PARAMS      = `ATW_R_PARAMS;
  localparam logic [15:0] SCRATCH     = `ATW_R_SCRATCH;
  localparam logic [15:0] IRQ_STATUS  = `ATW_R_IRQ_STATUS;
  localparam logic [15:0] IRQ_ENABLE  = `ATW_R_IRQ_ENABLE;
  localparam logic [15:0] CLOCK_ID_LO = `ATW_R_CLOCK_ID_LO;
  localparam logic [15:0] CLOCK_ID_HI = `ATW_R_CLOCK_ID_HI;
  localparam logic [15:0] PORT_RESET  = `ATW_R_PORT_RESET;
  localparam logic [15:0] DOM_RESET   = `ATW_R_DOM_RESET;
  localparam logic [15:0] EPOCHS      = `ATW_R_EPOCHS;
  localparam logic [15:0] DOM_EPOCHS  = 16'h0054;

  function automatic logic [15:0] DOM_CFG(int d);
    return `ATW_R_DOM_CFG0 + 16'(4 * d);
  endfunction

  function automatic logic [31:0] dom_cfg_value(bit enable, int domain_number,
                                                int major_sdo = 1, int minor_sdo = 0);
    return {4'd0, 8'(minor_sdo), 4'(major_sdo), 8'(domain_number), 7'd0, enable};
  endfunction

  // Clock block
  localparam logic [15:0] CLK_SNAPSHOT       = `ATW_WIN_CLK + 16'h000;
  localparam logic [15:0] CLK_LOCAL_FRAC     = `ATW_WIN_CLK + 16'h010;
  localparam logic [15:0] CLK_LOCAL_NS       = `ATW_WIN_CLK + 16'h014;
  localparam logic [15:0] CLK_LOCAL_SEC_LO   = `ATW_WIN_CLK + 16'h018;
  localparam logic [15:0] CLK_LOCAL_SEC_HI   = `ATW_WIN_CLK + 16'h01C;
  localparam logic [15:0] CLK_LOCAL_INC_NS   = `ATW_WIN_CLK + 16'h020;
  localparam logic [15:0] CLK_LOCAL_INC_FRAC = `ATW_WIN_CLK + 16'h024;

  function automatic logic [15:0] clk_dom(int d, int offset);
    return `ATW_WIN_CLK + 16'h100 + 16'(16'h40 * d) + 16'(offset);
  endfunction

  function automatic logic [15:0] TIME_FRAC(int d);   return clk_dom(d, 'h00); endfunction
  function automatic logic [15:0] TIME_NS(int d);     return clk_dom(d, 'h04); endfunction
  function automatic logic [15:0] TIME_SEC_LO(int d); return clk_dom(d, 'h08); endfunction
  function automatic logic [15:0] TIME_SEC_HI(int d); return clk_dom(d, 'h0C); endfunction
  function automatic logic [15:0] INC_NS(int d);      return clk_dom(d, 'h10); endfunction
  function automatic logic [15:0] INC_FRAC(int d);    return clk_dom(d, 'h14); endfunction
  function automatic logic [15:0] ADJ(int d);         return clk_dom(d, 'h18); endfunction
  function automatic logic [15:0] SET_FRAC(int d);    return clk_dom(d, 'h20); endfunction
  function automatic logic [15:0] SET_NS(int d);      return clk_dom(d, 'h24); endfunction
  function automatic logic [15:0] SET_SEC_LO(int d);  return clk_dom(d, 'h28); endfunction
  function automatic logic [15:0] SET_SEC_HI(int d);  return clk_dom(d, 'h2C); endfunction
  function automatic logic [15:0] CMD(int d);         return clk_dom(d, 'h30); endfunction
  function automatic logic [15:0] SLEW_RATE(int d);   return clk_dom(d, 'h34); endfunction
  function automatic logic [15:0] SLEW_AMOUNT(int d); return clk_dom(d, 'h38); endfunction
  function automatic logic [15:0] STEP_STATUS(int d); return clk_dom(d, 'h3C); endfunction

  localparam int CMD_LOAD = 1;
  localparam int CMD_STEP = 2;
  localparam int CMD_SLEW = 3;

  // Block and port windows
  function automatic logic [15:0] port_win(int p, logic [15:0] sub, int offset);
    return `ATW_WIN_PORT0 + 16'(`ATW_WIN_PORT_STRIDE * p) + sub + 16'(offset);
  endfunction

  function automatic logic [15:0] PORT_RX(int p, int offset);
    return port_win(p, `ATW_PWIN_RX, offset);
  endfunction

  function automatic logic [15:0] PORT_TSU(int p, int offset);
    return port_win(p, `ATW_PWIN_TSU, offset);
  endfunction

  function automatic logic [15:0] PORT_TX(int p, int offset);
    return port_win(p, `ATW_PWIN_TX, offset);
  endfunction

  function automatic logic [15:0] PORT_EDIT(int p, int offset);
    return port_win(p, `ATW_PWIN_EDIT, offset);
  endfunction

  function automatic logic [15:0] SERVO(int offset);  return `ATW_WIN_SERVO + 16'(offset);  endfunction
  function automatic logic [15:0] SYNC(int offset);   return `ATW_WIN_SYNC + 16'(offset);   endfunction
  function automatic logic [15:0] BMCA(int offset);   return `ATW_WIN_BMCA + 16'(offset);   endfunction
  function automatic logic [15:0] PDELAY(int offset); return `ATW_WIN_PDELAY + 16'(offset); endfunction
  function automatic logic [15:0] MON(int offset);    return `ATW_WIN_MON + 16'(offset);    endfunction
  function automatic logic [15:0] IO(int offset);     return `ATW_WIN_IO + 16'(offset);     endfunction

  // Servo, per domain at 0x40 x d
  function automatic logic [15:0] SERVO_REG(int d, int offset);
    return `ATW_WIN_SERVO + 16'(16'h40 * d) + 16'(offset);
  endfunction

  function automatic logic [15:0] SERVO_CFG(int d);      return SERVO_REG(d, 'h00); endfunction
  function automatic logic [15:0] SERVO_STATUS(int d);   return SERVO_REG(d, 'h20); endfunction
  function automatic logic [15:0] SERVO_SAMPLES(int d);  return SERVO_REG(d, 'h30); endfunction
  function automatic logic [15:0] SERVO_STEPS(int d);    return SERVO_REG(d, 'h3C); endfunction
  function automatic logic [15:0] SERVO_REJECTED(int d); return SERVO_REG(d, 'h38); endfunction
  function automatic logic [15:0] SERVO_STALE(int d);    return SERVO_REG(d, 'h34); endfunction

  // Sync, per domain at 0x80 x d
  function automatic logic [15:0] SYNC_REG(int d, int offset);
    return `ATW_WIN_SYNC + 16'(16'h80 * d) + 16'(offset);
  endfunction

  function automatic logic [15:0] SYNC_CFG(int d);             return SYNC_REG(d, 'h00); endfunction
  function automatic logic [15:0] SYNC_INTERVAL(int d);        return SYNC_REG(d, 'h04); endfunction
  function automatic logic [15:0] SYNC_LOG_INTERVAL(int d);    return SYNC_REG(d, 'h08); endfunction
  function automatic logic [15:0] SYNC_RECEIPT_TIMEOUT(int d); return SYNC_REG(d, 'h0C); endfunction
  function automatic logic [15:0] SYNC_RX_SYNC(int d);         return SYNC_REG(d, 'h10); endfunction
  function automatic logic [15:0] SYNC_RX_FU(int d);           return SYNC_REG(d, 'h14); endfunction
  function automatic logic [15:0] SYNC_DISCARD_STALE(int d);   return SYNC_REG(d, 'h18); endfunction
  function automatic logic [15:0] SYNC_FU_NO_MATCH(int d);     return SYNC_REG(d, 'h1C); endfunction
  function automatic logic [15:0] SYNC_RECEIPT_TIMEOUTS(int d); return SYNC_REG(d, 'h20); endfunction
  function automatic logic [15:0] SYNC_SLAVE_PORT(int d);      return SYNC_REG(d, 'h44); endfunction
  function automatic logic [15:0] SYNC_RATE_RATIO(int d);      return SYNC_REG(d, 'h40); endfunction
  function automatic logic [15:0] SYNC_ONE_STEP_OPER(int d);   return SYNC_REG(d, 'h4C); endfunction
  function automatic logic [15:0] SYNC_TX_SYNC(int d);         return SYNC_REG(d, 'h24); endfunction
  function automatic logic [15:0] SYNC_TX_FU(int d);           return SYNC_REG(d, 'h28); endfunction
  function automatic logic [15:0] SYNC_REC_MISMATCH(int d);    return SYNC_REG(d, 'h2C); endfunction
  localparam logic [15:0] SYNC_ONE_STEP_CFG = `ATW_WIN_SYNC + 16'h200;

  // BMCA, per domain at 0x80 x d
  function automatic logic [15:0] BMCA_REG(int d, int offset);
    return `ATW_WIN_BMCA + 16'(16'h80 * d) + 16'(offset);
  endfunction

  function automatic logic [15:0] BMCA_CFG(int d);            return BMCA_REG(d, 'h00); endfunction
  function automatic logic [15:0] PORT_ROLE(int d);           return BMCA_REG(d, 'h0C); endfunction
  function automatic logic [15:0] ANN_INTERVAL(int d);        return BMCA_REG(d, 'h10); endfunction
  function automatic logic [15:0] ANN_LOG_INTERVAL(int d);    return BMCA_REG(d, 'h14); endfunction
  function automatic logic [15:0] ANN_RECEIPT_TIMEOUT(int d); return BMCA_REG(d, 'h18); endfunction
  function automatic logic [15:0] ROLE_STATUS(int d);         return BMCA_REG(d, 'h2C); endfunction
  function automatic logic [15:0] GM_INFO(int d);             return BMCA_REG(d, 'h30); endfunction
  function automatic logic [15:0] NBR_STATUS(int d);          return BMCA_REG(d, 'h48); endfunction
  function automatic logic [15:0] SIG_RECEIPT_TIMEOUT(int d); return BMCA_REG(d, 'h4C); endfunction

  localparam int ROLE_DISABLED = 0;
  localparam int ROLE_MASTER = 1;
  localparam int ROLE_SLAVE = 2;
  localparam int ROLE_PASSIVE = 3;

  // Peer delay, global and per port at 0x100 + 0x40 x p
  localparam logic [15:0] PD_CFG          = `ATW_WIN_PDELAY + 16'h000;
  localparam logic [15:0] PD_INTERVAL     = `ATW_WIN_PDELAY + 16'h004;
  localparam logic [15:0] PD_LOG_INTERVAL = `ATW_WIN_PDELAY + 16'h008;
  localparam logic [15:0] PD_TIMEOUT      = `ATW_WIN_PDELAY + 16'h00C;
  localparam logic [15:0] PD_NRR_WINDOW   = `ATW_WIN_PDELAY + 16'h010;
  localparam logic [15:0] PD_DELAY_THRESH = `ATW_WIN_PDELAY + 16'h020;
  localparam logic [15:0] PD_GATE         = `ATW_WIN_PDELAY + 16'h024;
  localparam logic [15:0] PD_GATE_LIMIT   = `ATW_WIN_PDELAY + 16'h028;
  localparam logic [15:0] PD_SELECT       = `ATW_WIN_PDELAY + 16'h02C;

  function automatic logic [15:0] PD_PORT(int p, int offset);
    return `ATW_WIN_PDELAY + 16'h100 + 16'(16'h40 * p) + 16'(offset);
  endfunction

  function automatic logic [15:0] MEAN_LINK_DELAY_LO(int p); return PD_PORT(p, 'h00); endfunction
  function automatic logic [15:0] MEAN_LINK_DELAY_HI(int p); return PD_PORT(p, 'h04); endfunction
  function automatic logic [15:0] NRR(int p);                return PD_PORT(p, 'h08); endfunction
  function automatic logic [15:0] PD_STATUS(int p);          return PD_PORT(p, 'h0C); endfunction
  function automatic logic [15:0] PD_LOST(int p);            return PD_PORT(p, 'h1C); endfunction
  function automatic logic [15:0] PD_MULTI_RESP(int p);      return PD_PORT(p, 'h20); endfunction
  function automatic logic [15:0] PD_REQ_REPEAT(int p);      return PD_PORT(p, 'h34); endfunction
  function automatic logic [15:0] PD_PORT_CFG(int p);        return PD_PORT(p, 'h38); endfunction

  // Monitor
  function automatic logic [15:0] MAX_TE_LO(int d); return `ATW_WIN_MON + 16'h100 + 16'(8 * d); endfunction
  function automatic logic [15:0] MAX_TE_HI(int d); return `ATW_WIN_MON + 16'h104 + 16'(8 * d); endfunction

  // Port RX counters and TSU registers, offsets inside the port window
  localparam int RX_FRAMES = 'h000;
  localparam int RX_PTP = 'h004;
  localparam int RX_GOOD = 'h008;
  localparam int RX_ERR_FIRST = 'h00C;
  localparam int RX_DROP_PDELAY = 'h02C;
  localparam int RX_DROP_EPOCH = 'h03C;
  localparam int RX_LAT_1G = 'h100;
  localparam int RX_LAT_100M = 'h104;
  localparam int TX_LAT_1G = 'h108;
  localparam int TX_LAT_100M = 'h10C;
  localparam int ASYMMETRY = 'h110;
  localparam int PHASE_LATE = 'h140;
  localparam int TX_SRC_MAC_LO = 'h200;
  localparam int TX_SRC_MAC_HI = 'h204;

  function automatic logic [15:0] PORT_REG(int p, int offset);
    return `ATW_WIN_PORT0 + 16'(`ATW_WIN_PORT_STRIDE * p) + 16'(offset);
  endfunction

endpackage
