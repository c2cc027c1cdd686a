package tb_kill_pkg;
  import kv_pkg::*;

  // ROB AGE
  // Same wrap bit: the larger index is younger. Different: the smaller is.
  function automatic bit bench_younger(rob_id_t a, rob_id_t b);
    bit a_wrap;
    bit b_wrap;
    int unsigned a_index;
    int unsigned b_index;
    a_wrap = a[$bits(rob_id_t)-1];
    b_wrap = b[$bits(rob_id_t)-1];
    a_index = int'(a[$bits(rob_id_t)-2:0]);
    b_index = int'(b[$bits(rob_id_t)-2:0]);
    if (a_wrap == b_wrap) return a_index > b_index;
    return a_index < b_index;
  endfunction

  // KILL RULE
  // Every micro-op a unit holds is uncommitted, so a full kill takes it
  // whatever its id. Callers keep released stores out themselves.
  function automatic bit bench_killed(kill_t kill, rob_id_t rob);
    if (kill.valid !== 1'b1) return 0;
    if (kill.all === 1'b1) return 1;
    return bench_younger(rob, kill.rob);
  endfunction
endpackage
