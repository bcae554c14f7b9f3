// Code positions of the SECDED data bits.
package eh_secded_pkg;

  // data bit i sits at the i-th codeword position that is not a power of two, counting from 3
  function automatic logic [63:0][7:0] positions(input int unsigned data_w);
    logic        [63:0][7:0] pos;
    int unsigned             next;

    pos  = '0;
    next = 3;
    for (int unsigned i = 0; i < data_w; i++) begin
      while ((next & (next - 1)) == 0) begin
        next++;
      end
      pos[i] = 8'(next);
      next++;
    end
    return pos;
  endfunction

endpackage
