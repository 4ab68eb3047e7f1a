  // Slave-port Sync pairing counters

  // Sync and Follow_Up rules of one slave port, without the Follow_Up expiry,
  // so it holds only while every Follow_Up comes within a Sync interval
  class atw_sync_pairing;
    bit          last_valid;
    logic [15:0] last_seq;
    logic [79:0] last_src;
    bit          pending_valid;
    logic [15:0] pending_seq;
    logic [79:0] pending_src;
    int          stale;
    int          no_match;
    int          paired;

    function new();
      clear();
      stale = 0;
      no_match = 0;
      paired = 0;
    endfunction

    function void clear();
      last_valid = 0;
      pending_valid = 0;
    endfunction

    // Returns 1 when the Sync is accepted
    function bit sync_in(logic [15:0] seq, logic [79:0] src);
      logic [15:0] distance;
      distance = seq - last_seq;
      if (last_valid && src == last_src && (distance == 0 || distance >= 16'h8000)) begin
        stale++;
        return 0;
      end
      last_valid = 1;
      last_seq = seq;
      last_src = src;
      pending_valid = 1;
      pending_seq = seq;
      pending_src = src;
      return 1;
    endfunction

    // Returns 1 when the Follow_Up completes the pending Sync
    function bit follow_up_in(logic [15:0] seq, logic [79:0] src);
      if (pending_valid && pending_seq == seq && pending_src == src) begin
        pending_valid = 0;
        paired++;
        return 1;
      end
      no_match++;
      return 0;
    endfunction
  endclass
