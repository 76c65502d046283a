// Odd-even route model

class mar_route_model;

  // Give the router port behind a direction bit
  static function int port_of(bit [`MAR_SET_W-1:0] set);
    for (int p = 0; p < `MAR_PORTS; p++) if (set[p]) return p;
    return -1;
  endfunction

  static function int count_of(bit [`MAR_SET_W-1:0] set);
    int n = 0;
    for (int p = 0; p < `MAR_PORTS; p++) n += set[p];
    return n;
  endfunction

  static function bit is_y_port(int port);
    return port == `MAR_PORT_NORTH || port == `MAR_PORT_SOUTH;
  endfunction

  static function int opposite(int port);
    case (port)
      `MAR_PORT_NORTH: return `MAR_PORT_SOUTH;
      `MAR_PORT_SOUTH: return `MAR_PORT_NORTH;
      `MAR_PORT_EAST: return `MAR_PORT_WEST;
      `MAR_PORT_WEST: return `MAR_PORT_EAST;
      default: return `MAR_PORT_LOCAL;
    endcase
  endfunction

  // Step one hop from (x, y) through a port
  static function void neighbor(int x, int y, int port, output int next_x, output int next_y);
    next_x = x;
    next_y = y;
    case (port)
      `MAR_PORT_NORTH: next_y = y + 1;
      `MAR_PORT_SOUTH: next_y = y - 1;
      `MAR_PORT_EAST: next_x = x + 1;
      `MAR_PORT_WEST: next_x = x - 1;
      default: ;
    endcase
  endfunction

  // Admissible output set at cur for a packet from src to dst
  static function bit [`MAR_SET_W-1:0] admissible(int mode, int cur_x, int cur_y, int src_x,
                                                   int dst_x, int dst_y);
    bit [`MAR_SET_W-1:0] set;
    bit [`MAR_SET_W-1:0] vertical;
    int dx;
    int dy;

    dx = dst_x - cur_x;
    dy = dst_y - cur_y;
    vertical = (dy > 0) ? `MAR_SET_NORTH : ((dy < 0) ? `MAR_SET_SOUTH : '0);
    set = '0;

    if (dx == 0 && dy == 0) return `MAR_SET_LOCAL;

    // XY: finish X first
    if (mode == `MAR_MODE_XY) begin
      if (dx > 0) return `MAR_SET_EAST;
      if (dx < 0) return `MAR_SET_WEST;
      return vertical;
    end

    // Odd-even rules of Chiu
    if (dx == 0) return vertical;
    if (dx > 0) begin
      if (dy == 0) return `MAR_SET_EAST;
      if (cur_x % 2 == 1 || cur_x == src_x) set |= vertical;
      if (dst_x % 2 == 1 || dx != 1) set |= `MAR_SET_EAST;
    end else begin
      set |= `MAR_SET_WEST;
      if (cur_x % 2 == 0) set |= vertical;
    end
    return set;
  endfunction

  // Preferred output of a two-way set, by path bit
  static function int preferred(bit [`MAR_SET_W-1:0] set, bit path);
    bit [`MAR_SET_W-1:0] y_part;
    y_part = set & (`MAR_SET_NORTH | `MAR_SET_SOUTH);
    if (count_of(set) == 1) return port_of(set);
    return path ? port_of(set & ~y_part) : port_of(y_part);
  endfunction

endclass
