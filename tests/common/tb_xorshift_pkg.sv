// tb_xorshift_pkg: the fixed-seed random source of the unit benches (xorshift32), so every run and
// every simulator draws the same stream; randomize() is too slow for streams of this length.
package tb_xorshift_pkg;

  class xorshift32;
    int unsigned state;

    function new(int unsigned seed);
      state = seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function bit flip();
      return next() % 2 == 1;
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function int between(int low, int high);
      return low + int'(next() % (high - low + 1));
    endfunction

    // A span wider than 32 bits draws two words, the first one high.
    function longint between_wide(longint low, longint high);
      longint unsigned span = longint'(high - low + 1);
      longint unsigned draw;
      draw[63:32] = next();
      draw[31:0]  = next();
      return low + longint'(draw % span);
    endfunction
  endclass

endpackage
