`timescale 1ns / 1ps
package agc_tb_pkg;

  // ERROR LOG
  int    error_count = 0;
  string first_error = "";
  int    print_limit = 20;
  int    nvar_compared = 0;          // CIR bursts whose noise variance was compared

  function automatic void tb_error(string source, string message);
    if (error_count == 0)
      first_error = {source, ": ", message};
    error_count++;
    if (error_count <= print_limit)
      $display("[%0t] ERROR %s: %s", $time, source, message);
    else if (error_count == print_limit + 1)
      $display("[%0t] further errors are counted only", $time);
  endfunction

  // RANDOM READY AND TIMING
  // Random choices come from this xorshift generator rather than $urandom, so a case folder
  // gives the same handshake pattern in every simulator. Each user keeps its own state.
  function automatic int unsigned prng_step(int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned prng_seed(int seed, int salt);
    int unsigned state;
    state = 32'h9E37_79B9 ^ seed ^ (salt * 32'h85EB_CA6B);
    if (state == 0)
      state = 32'h1234_5678;
    repeat (4) state = prng_step(state);
    return state;
  endfunction

  // CASE FOLDER
  function automatic string case_path(string name);
    string dir;
    if (!$value$plusargs("case_dir=%s", dir))
      dir = ".";
    return {dir, "/", name};
  endfunction

  function automatic string case_name();
    string dir;
    int last;
    if (!$value$plusargs("case_dir=%s", dir))
      dir = ".";
    while (dir.len() > 1 && dir[dir.len()-1] == "/")
      dir = dir.substr(0, dir.len() - 2);
    last = -1;
    for (int i = 0; i < dir.len(); i++)
      if (dir[i] == "/")
        last = i;
    return dir.substr(last + 1, dir.len() - 1);
  endfunction

endpackage
