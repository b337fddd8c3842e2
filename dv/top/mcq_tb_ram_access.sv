// Testbench access to the simulation model of every RAM wrapper, for error injection

module mcq_tb_ram_access #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
);

  import "DPI-C" context function void mcq_tb_ram_register(
    input string path,
    input int    width,
    input int    depth
  );

  export "DPI-C" function mcq_tb_ram_flip;

  // Inverts one stored bit. The C++ side selects the instance with svSetScope.
  function automatic int mcq_tb_ram_flip(input int address, input int bit_index);
    if (address < 0 || address >= int'(DEPTH) || bit_index < 0 || bit_index >= int'(WIDTH))
      return 0;
    g_model.memory[address][bit_index] = ~g_model.memory[address][bit_index];
    return 1;
  endfunction

  initial mcq_tb_ram_register($sformatf("%m"), int'(WIDTH), int'(DEPTH));

endmodule

bind mcq_ram_1p mcq_tb_ram_access #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_access ();

bind mcq_ram_1r1w mcq_tb_ram_access #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_tb_access ();
