// =============================================================================
// inv_gf2_pkg.sv : linear solve over GF(2) for chosen key hashes
// =============================================================================

package inv_gf2_pkg;

  // Solves columns * x = target, where columns[i] is the image of bit i of x,
  // by elimination from the top bit down. The system must be regular.
  function automatic logic [31:0] solve_gf2(input logic [31:0] columns[32],
                                            input logic [31:0] target);
    /* verilator no_inline_task */
    logic [31:0] basis [32];
    logic [31:0] combo [32];
    bit          have  [32];
    logic [31:0] vector;
    logic [31:0] choice;
    logic [31:0] result;
    foreach (have[index]) have[index] = 1'b0;

    for (int column = 0; column < 32; column++) begin
      vector = columns[column];
      choice = 32'd1 << column;
      for (int top = 31; top >= 0; top--) begin
        if (vector[top]) begin
          if (!have[top]) begin
            basis[top] = vector;
            combo[top] = choice;
            have[top]  = 1'b1;
            break;
          end
          vector ^= basis[top];
          choice ^= combo[top];
        end
      end
    end

    result = '0;
    vector = target;
    for (int top = 31; top >= 0; top--) begin
      if (vector[top]) begin
        if (!have[top]) $fatal(1, "solve_gf2: singular system");
        vector ^= basis[top];
        result ^= combo[top];
      end
    end
    return result;
  endfunction

endpackage
