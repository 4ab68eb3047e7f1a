// Servo sample log

`include "atw_defs.vh"

package atw_smp_pkg;

  typedef struct {
    int                      inst;
    logic [`ATW_SMP_W-1:0]   data;
    realtime                 taken;
  } atw_smp_item_t;

  atw_smp_item_t items[$];
  int taken_count[int];

  // Record a sample the servo took, with the testbench instance it belongs to
  function automatic void record(int inst, logic [`ATW_SMP_W-1:0] data);
    atw_smp_item_t item;
    item.inst = inst;
    item.data = data;
    item.taken = $realtime;
    items.push_back(item);
    if (!taken_count.exists(inst)) taken_count[inst] = 0;
    taken_count[inst]++;
  endfunction

  function automatic int count(int inst);
    return taken_count.exists(inst) ? taken_count[inst] : 0;
  endfunction

  // Instance index from a path such as tb_top.g_node[2].dut.u_servo.u_mon
  function automatic int inst_of(string path);
    int value;
    value = -1;
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "g_node[") begin
        value = 0;
        for (int j = i + 7; j < path.len() && path[j] >= "0" && path[j] <= "9"; j++) begin
          value = value * 10 + (path[j] - "0");
        end
        break;
      end
    end
    return value;
  endfunction

endpackage
