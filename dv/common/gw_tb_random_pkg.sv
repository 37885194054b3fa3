package gw_tb_random_pkg;

  // xorshift64, seeded from the run seed and a per-testbench offset
  class tb_random;
    longint unsigned state;

    function new(longint unsigned seed, longint unsigned offset = 1);
      state = (seed + offset) * 64'h9e3779b97f4a7c15;
      void'(next());
      void'(next());
    endfunction

    function longint unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state;
    endfunction

    function int below(int n);
      if (n <= 1) return 0;
      return int'(next() % longint'(n));
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

endpackage
