// Bit positions of the (128,120) entry code
package mtc_secded_pkg;

  // Data bit i sits at the i-th position of 1..127 that is not a power of
  // two. Stepping over each power of two in turn finds it in seven steps.
  function automatic logic [6:0] data_position(input int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned power = 0; power < 7; power++) begin
      if (position >= (1 << power)) position++;
    end
    return 7'(position);
  endfunction

endpackage
