// Bit positions of the (128,120) entry code
package mtc_secded_pkg;

  // Data bit i sits at the i-th position of 1..127 that is not a power of two
  function automatic logic [6:0] data_position(input int unsigned index);
    logic [6:0]  position;
    int unsigned seen;
    position = '0;
    seen = 0;
    for (int unsigned candidate = 1; candidate < 128; candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (seen == index) position = 7'(candidate);
        seen++;
      end
    end
    return position;
  endfunction

endpackage
