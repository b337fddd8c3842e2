// Code geometry shared by the SECDED encoder and decoder
package mcq_secded_pkg;

  localparam int unsigned MAX_DATA_W = 1024;

  // Smallest r with 2**r >= data_w + r + 1
  function automatic int unsigned check_width(int unsigned data_w);
    return $clog2(data_w + $clog2(data_w + $clog2(data_w) + 1) + 1);
  endfunction

  function automatic int unsigned code_width(int unsigned data_w);
    return data_w + check_width(data_w) + 1;
  endfunction

  // Hamming position of data bit index: the index-th position from 3 upwards
  // that is not a power of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    while (count <= index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        count++;
      end
    end
    return position;
  endfunction

  // Data bits covered by check bit k
  function automatic logic [MAX_DATA_W-1:0] cover_mask(int unsigned data_w, int unsigned k);
    logic [MAX_DATA_W-1:0] mask;
    int unsigned position;
    int unsigned index;
    mask = '0;
    position = 2;
    index = 0;
    while (index < data_w) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        mask[index] = ((position >> k) & 1) != 0;
        index++;
      end
    end
    return mask;
  endfunction

endpackage
