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
