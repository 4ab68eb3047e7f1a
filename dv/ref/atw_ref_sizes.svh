  // Relayed pathTrace and class FIFO bookkeeping

  // Trace of a relayed Announce: the stored entries of the received trace,
  // then the relay's own clockIdentity. A received trace longer than the
  // store, or one that got no slot, is relayed without a TLV.
  function automatic bit atw_relayed_trace(logic [63:0] received[$], bit stored, logic [63:0] own_id,
                                           output logic [63:0] relayed[$]);
    relayed.delete();
    if (!stored || received.size() > 64) return 0;
    foreach (received[k]) relayed.push_back(received[k]);
    relayed.push_back(own_id);
    return 1;
  endfunction

  // Descriptors of one class that a full FIFO drops: every valid frame of the
  // class makes one descriptor, which the engine either takes or loses
  function automatic int atw_class_drops(int frames, int taken);
    return frames - taken;
  endfunction

  // Longest wait of a port's queued descriptor for its engine's read grant, in
  // cycles. The pdelay engine turns its three classes in R = 3 + 24 cycles,
  // the sync engine its five in R = 5 x (3 x NUM_PORTS + 38) + 24, and the BMCA
  // reads a descriptor every 6 + 17 cycles at most.
  function automatic longint atw_class_pop_bound(int class_index, int num_ports);
    case (class_index)
      `ATW_CLASS_PDELAY: return longint'(num_ports) * 27;
      `ATW_CLASS_SYNC: return longint'(num_ports) * (5 * longint'(3 * num_ports + 38) + 24);
      default: return longint'(num_ports) * 23;
    endcase
  endfunction

  // Most descriptors one class FIFO can lose for the given push cycles when
  // every head is taken exactly bound cycles after it reaches the head, the
  // slowest service the bound allows. A pop in the cycle of a push is taken
  // to come after it, so the figure stays an upper bound.
  function automatic int atw_class_drop_bound(longint push[$], int depth, longint bound);
    int drops;
    int level;
    longint head_start;
    drops = 0;
    level = 0;
    head_start = 0;
    foreach (push[i]) begin
      while (level > 0 && head_start + bound < push[i]) begin
        level--;
        head_start += bound;
      end
      if (level == depth) begin
        drops++;
      end else begin
        if (level == 0) head_start = push[i];
        level++;
      end
    end
    return drops;
  endfunction

  // Longest time from the push of a descriptor to the end of the job that
  // takes it, for a FIFO of the given depth served at the slowest rate the
  // bound allows: depth pops of the bound, then the longest job. A reset
  // later than this cannot touch the descriptor. An announce descriptor is
  // written in 5 cycles, waits the bound for itself and every descriptor
  // ahead of it, is read in 5 and evaluated in the cycle after.
  function automatic longint atw_class_inflight_window(int class_index, int num_ports, int depth);
    case (class_index)
      `ATW_CLASS_PDELAY: return longint'(depth) * atw_class_pop_bound(class_index, num_ports) + 1;
      `ATW_CLASS_SYNC:
      return longint'(depth) * atw_class_pop_bound(class_index, num_ports) + longint'(3 * num_ports + 38);
      default: return longint'(depth) * atw_class_pop_bound(class_index, num_ports) + 2 * `ATW_DA_WORDS + 1;
    endcase
  endfunction

  // Descriptors of one port and class that one port reset can remove
  // without a count: the FIFO, the front end register and the job in
  // progress. A domain reset can reach the FIFOs of every port.
  function automatic int atw_reset_loss_cap(int depth, int ports_reached);
    return ports_reached * depth + 2;
  endfunction
