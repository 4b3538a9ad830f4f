// Unit testbench helpers

package acf_unit_tb_pkg;

  import acf_pkg::*;

  // Seeded xorshift generator
  class acf_unit_random;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) << 17) ^ 64'(seed);
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int below(int limit);
      return int'(next() % 32'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int chance);
      return below(100) < chance;
    endfunction

    function logic [LINE_W-1:0] line_word();
      logic [LINE_W-1:0] value;
      for (int w = 0; w < LINE_W / 32; w++) value[32*w+:32] = next();
      return value;
    endfunction

    // Draw the bit distance to the next error at a given error ratio
    function int error_gap(real ratio);
      real uniform;
      uniform = (real'(next()) + 1.0) / 4294967296.0;
      return 1 + int'($floor($ln(uniform) / $ln(1.0 - ratio)));
    endfunction
  endclass

  // Pass and fail tally with a report limit
  class acf_unit_report;
    string name;
    int passed;
    int failed;
    int limit;

    function new(string bench);
      name   = bench;
      passed = 0;
      failed = 0;
      limit  = 20;
    endfunction

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= limit) $display("%s: FAIL %s", name, what);
        if (failed == limit) $display("%s: further failures not printed", name);
      end
    endfunction

    function void note(string what);
      $display("%s: %s", name, what);
    endfunction

    // Print the closing line and stop
    function void finish();
      $display("%s: %0d passed, %0d failed", name, passed, failed);
      if (failed != 0 || passed == 0) $fatal(1, "%s: test failed", name);
      $finish;
    endfunction
  endclass

endpackage
