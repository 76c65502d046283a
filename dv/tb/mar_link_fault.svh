// Mesh link corruption record

// One corrupted word as the test channel applied it
typedef struct {
  int link;
  bit reverse;
  longint cycle;
  logic [`MAR_FWD_W-1:0] flips;
  int control_bits;
  int data_bits;
  bit flit;
  int outcome;
} mar_link_error_t;

// Settings and record of the corrupting link channels, one entry per link. A link is
// named by the node that receives its forward word and the input direction there.
class mar_link_fault;
  localparam int LINKS = 256;
  localparam int OUTCOME_CLEAN = 0;
  localparam int OUTCOME_CORRECTED = 1;
  localparam int OUTCOME_UNCORRECTABLE = 2;

  // An uncorrectable word this many cycles after any earlier one on its link is taken as
  // arriving outside a replay wait. The specification bounds the round trip at five cycles
  // and the timeout at 16, so a wait with no further error has ended by then.
  localparam int QUIET_CYCLES = 32;

  // Rates in words per million, and patterns of 1 bit, 2 bits or either (0)
  static bit enabled = 1;
  static int forward_rate[LINKS];
  static int reverse_rate[LINKS];
  static int flip_bits = 0;
  static logic [`MAR_FWD_W-1:0] forward_stuck[LINKS];

  // Flips for the coming cycles of a link, one entry per cycle, taken ahead of the rates
  static logic [`MAR_FWD_W-1:0] forward_script[LINKS][$];
  static logic [`MAR_REV_W-1:0] reverse_script[LINKS][$];
  static bit present[LINKS];
  static int links_present = 0;
  static bit configured = 0;

  // Record since the last mesh reset
  static bit keep_errors = 1;
  static mar_link_error_t errors[$];
  static int forward_corrected[LINKS];
  static int forward_uncorrectable[LINKS];
  static int forward_quiet_uncorrectable[LINKS];
  static int reverse_corrected[LINKS];
  static int reverse_uncorrectable[LINKS];
  static longint last_uncorrectable[LINKS];
  static longint first_forward_uncorrectable[LINKS];

  static function int index(int x, int y, int direction);
    return (y * 8 + x) * `MAR_DIRS + direction;
  endfunction

  static function int link_x(int link);
    return (link / `MAR_DIRS) % 8;
  endfunction

  static function int link_y(int link);
    return (link / `MAR_DIRS) / 8;
  endfunction

  static function int link_direction(int link);
    return link % `MAR_DIRS;
  endfunction

  static function string describe(int link);
    string names[4] = '{"north", "east", "south", "west"};
    return $sformatf("(%0d,%0d) %s input", link_x(link), link_y(link), names[link_direction(link)]);
  endfunction

  // Read the number inside the brackets after a generate block name
  static function int bracket_number(string path, string block);
    int value = 0;
    int digits = 0;
    for (int start = 0; start + block.len() < path.len(); start++) begin
      if (path.substr(start, start + block.len() - 1) == block && path[start+block.len()] == "[") begin
        for (int position = start + block.len() + 1; position < path.len(); position++) begin
          if (path[position] < "0" || path[position] > "9") break;
          value = value * 10 + (path[position] - "0");
          digits++;
        end
        return digits > 0 ? value : -1;
      end
    end
    return -1;
  endfunction

  // Take the rates of every link from the plusargs once
  static function void configure();
    int rate;
    string bits;
    if (configured) return;
    configured = 1;
    foreach (forward_rate[link]) begin
      forward_rate[link] = 0;
      reverse_rate[link] = 0;
      forward_stuck[link] = '0;
    end
    if ($value$plusargs("LINK_ERROR_RATE=%d", rate)) set_rates(rate, -1);
    if ($value$plusargs("LINK_REVERSE_RATE=%d", rate)) set_rates(-1, rate);
    if ($value$plusargs("LINK_ERROR_BITS=%s", bits)) flip_bits = bits == "1" ? 1 : (bits == "2" ? 2 : 0);
    clear_record();
  endfunction

  // Name a channel by its place in the mesh
  static function int attach(string path);
    int x = bracket_number(path, "g_col");
    int y = bracket_number(path, "g_row");
    int direction = bracket_number(path, "g_dir");
    int link;
    configure();
    if (x < 0 || y < 0 || direction < 0 || x > 7 || y > 7) begin
      mar_log::error($sformatf("link channel %s: no mesh position in its name", path));
      return -1;
    end
    link = index(x, y, direction);
    present[link] = 1;
    links_present++;
    return link;
  endfunction

  // Set the rate of every link, leaving a negative one unchanged
  static function void set_rates(int forward, int reverse);
    foreach (forward_rate[link]) begin
      if (forward >= 0) forward_rate[link] = forward;
      if (reverse >= 0) reverse_rate[link] = reverse;
    end
  endfunction

  static function void clear_record();
    errors.delete();
    foreach (forward_corrected[link]) clear_link(link);
  endfunction

  static function void clear_link(int link);
    forward_corrected[link] = 0;
    forward_uncorrectable[link] = 0;
    forward_quiet_uncorrectable[link] = 0;
    reverse_corrected[link] = 0;
    reverse_uncorrectable[link] = 0;
    last_uncorrectable[link] = -1000;
    first_forward_uncorrectable[link] = -1;
  endfunction

  static function bit control_bit(int bit_index);
    return bit_index >= 256 && bit_index <= 303;
  endfunction

  // Flip one bit, or two different ones, of a word
  static function logic [`MAR_FWD_W-1:0] random_flips(int width);
    logic [`MAR_FWD_W-1:0] flips = '0;
    int count = flip_bits == 0 ? 1 + int'($urandom_range(1)) : flip_bits;
    int first = int'($urandom_range(width - 1));
    int second;
    flips[first] = 1'b1;
    if (count == 2) begin
      do second = int'($urandom_range(width - 1)); while (second == first);
      flips[second] = 1'b1;
    end
    return flips;
  endfunction

  // Set the flips of one word a number of cycles after the next rising edge. A test sets its
  // script away from the rising edge, so that every channel starts it on the same edge.
  static function void script_forward(int link, int cycle, logic [`MAR_FWD_W-1:0] flips);
    while (forward_script[link].size() <= cycle) forward_script[link].push_back('0);
    forward_script[link][cycle] = flips;
  endfunction

  static function void script_reverse(int link, int cycle, logic [`MAR_REV_W-1:0] flips);
    while (reverse_script[link].size() <= cycle) reverse_script[link].push_back('0);
    reverse_script[link][cycle] = flips;
  endfunction

  static function bit scripts_done();
    foreach (present[link])
      if (forward_script[link].size() != 0 || reverse_script[link].size() != 0) return 0;
    return 1;
  endfunction

  static function logic [`MAR_FWD_W-1:0] next_forward(int link);
    if (forward_script[link].size() != 0) return forward_script[link].pop_front();
    if (forward_stuck[link] != 0) return forward_stuck[link];
    if (!enabled || forward_rate[link] == 0 || $urandom_range(999_999) >= forward_rate[link]) return '0;
    return random_flips(`MAR_FWD_W);
  endfunction

  static function logic [`MAR_REV_W-1:0] next_reverse(int link);
    if (reverse_script[link].size() != 0) return reverse_script[link].pop_front();
    if (!enabled || reverse_rate[link] == 0 || $urandom_range(999_999) >= reverse_rate[link]) return '0;
    return `MAR_REV_W'(random_flips(`MAR_REV_W));
  endfunction

  // Predict the decode of a forward word from the flips in each code. Each code corrects one
  // bit and reports two, and more than two bits in a code are never injected.
  static function int forward_outcome(logic [`MAR_FWD_W-1:0] flips, output int control_bits,
                                      output int data_bits);
    control_bits = 0;
    data_bits = 0;
    for (int bit_index = 0; bit_index < `MAR_FWD_W; bit_index++)
      if (flips[bit_index]) begin
        if (control_bit(bit_index)) control_bits++;
        else data_bits++;
      end
    if (control_bits > 1 || data_bits > 1) return OUTCOME_UNCORRECTABLE;
    if (control_bits + data_bits > 0) return OUTCOME_CORRECTED;
    return OUTCOME_CLEAN;
  endfunction

  // Record the flips of the cycle that ends now, or forget the link while the mesh is in reset
  static function void note(int link, logic [`MAR_FWD_W-1:0] forward_flips, logic [`MAR_REV_W-1:0] reverse_flips,
                            bit flit, bit live);
    mar_link_error_t entry;
    if (link < 0) return;
    if (!live) begin
      if (errors.size() != 0) begin
        mar_link_error_t kept[$];
        foreach (errors[position]) if (errors[position].link != link) kept.push_back(errors[position]);
        errors = kept;
      end
      clear_link(link);
      return;
    end
    entry.link = link;
    entry.cycle = mar_probe::mesh_cycle;
    entry.flit = flit;
    if (forward_flips != 0) begin
      entry.reverse = 0;
      entry.flips = forward_flips;
      entry.outcome = forward_outcome(forward_flips, entry.control_bits, entry.data_bits);
      if (entry.outcome == OUTCOME_CORRECTED) forward_corrected[link]++;
      if (entry.outcome == OUTCOME_UNCORRECTABLE) begin
        forward_uncorrectable[link]++;
        if (entry.cycle - last_uncorrectable[link] > QUIET_CYCLES) forward_quiet_uncorrectable[link]++;
        if (first_forward_uncorrectable[link] < 0) first_forward_uncorrectable[link] = entry.cycle;
        last_uncorrectable[link] = entry.cycle;
      end
      if (keep_errors) errors.push_back(entry);
    end
    if (reverse_flips != 0) begin
      entry.reverse = 1;
      entry.flips = `MAR_FWD_W'(reverse_flips);
      entry.control_bits = 0;
      entry.data_bits = $countones(reverse_flips);
      entry.outcome = entry.data_bits == 1 ? OUTCOME_CORRECTED : OUTCOME_UNCORRECTABLE;
      if (entry.outcome == OUTCOME_CORRECTED) reverse_corrected[link]++;
      else begin
        reverse_uncorrectable[link]++;
        last_uncorrectable[link] = entry.cycle;
      end
      if (keep_errors) errors.push_back(entry);
    end
  endfunction

  // Sum the record over every link
  static function void totals(output int corrected, output int uncorrectable, output int reverse_corrected_all,
                              output int reverse_uncorrectable_all);
    corrected = 0;
    uncorrectable = 0;
    reverse_corrected_all = 0;
    reverse_uncorrectable_all = 0;
    foreach (present[link])
      if (present[link]) begin
        corrected += forward_corrected[link];
        uncorrectable += forward_uncorrectable[link];
        reverse_corrected_all += reverse_corrected[link];
        reverse_uncorrectable_all += reverse_uncorrectable[link];
      end
  endfunction
endclass
