// filter set of a line, worked out apart from the home's package
function automatic int unsigned tb_sf_set(line_t line, int unsigned sets);
  longint unsigned above_slice = longint'(line) / Slices;
  return int'((above_slice % sets) ^ ((above_slice / sets) % sets));
endfunction

function automatic int unsigned tb_log2(int unsigned value);
  int unsigned bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
endfunction

// lines aimed at one filter set of one slice, whose low index field is the set XOR the high one
class tb_home_aim;
  int unsigned sets;
  int unsigned set_bits;
  int unsigned errors;

  function new(int unsigned sets);
    this.sets = sets;
    set_bits = tb_log2(sets);
  endfunction

  // high picks the partner field, upper the bits above both fields
  function line_t line_of(line_t base, int unsigned slice, int unsigned set, int unsigned high,
                          longint unsigned upper);
    longint unsigned value = longint'(base);
    value += longint'(slice);
    value += longint'((set ^ high) % sets) << SliceWidth;
    value += longint'(high % sets) << (SliceWidth + set_bits);
    value += upper << (SliceWidth + 2 * set_bits);
    return line_t'(value);
  endfunction

  // both index functions must agree on every line that a test aims
  function bit check(line_t line, int unsigned slice, int unsigned set);
    int unsigned mine = tb_sf_set(line, sets);
    int unsigned published = int'(sf_set_of(line, set_bits));
    if (mine != set || published != set || int'(line_slice(line)) != slice) begin
      errors++;
      $error("line %h: aimed at slice %0d set %0d, testbench index %0d, published index %0d",
             line, slice, set, mine, published);
      return 0;
    end
    return 1;
  endfunction

endclass
