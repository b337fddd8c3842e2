// Bench random source: xorshift64 seeded from a readable seed name
package mcq_unit_random_pkg;

  function automatic longint unsigned seed_from_name(string name);
    longint unsigned hash;
    hash = 64'hcbf2_9ce4_8422_2325;
    for (int i = 0; i < name.len(); i++) begin
      hash = (hash ^ longint'(name[i])) * 64'h0000_0100_0000_01b3;
    end
    return (hash == 0) ? 64'h1 : hash;
  endfunction

  function automatic longint unsigned next_random(ref longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

endpackage
