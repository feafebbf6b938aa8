// Mesh walk and resource ids as the specification gives them. The including module declares MeshX and
// MeshY.

function automatic int unsigned link_id(int x, int y, int unsigned dir);
  int unsigned vertical_base;
  vertical_base = 32 + 2 * (MeshX - 1) * MeshY;
  case (dir)
    1: return 32 + 2 * ((MeshX - 1) * y + x);
    3: return 32 + 2 * ((MeshX - 1) * y + (x - 1)) + 1;
    2: return vertical_base + 2 * (MeshX * y + x);
    default: return vertical_base + 2 * (MeshX * (y - 1) + x) + 1;
  endcase
endfunction

function automatic bit leaves_mesh(int x, int y, int unsigned dir);
  case (dir)
    0: return y == 0;
    1: return x == MeshX - 1;
    2: return y == MeshY - 1;
    default: return x == 0;
  endcase
endfunction

// heading after a relative turn: left from north is west
function automatic int unsigned turned(int unsigned heading, int unsigned turn);
  case (turn)
    1: return (heading + 3) % 4;
    2: return (heading + 1) % 4;
    default: return heading;
  endcase
endfunction

function automatic void move(int unsigned heading, ref int x, ref int y);
  case (heading)
    0: y--;
    1: x++;
    2: y++;
    default: x--;
  endcase
endfunction

// tile, router, links and last router of a route, up to its first eject code
function automatic logic [79:0] path_of(int unsigned src, logic [25:0] route);
  logic [79:0] path;
  int x;
  int y;
  int unsigned heading;
  path = '0;
  x = src % MeshX;
  y = src / MeshX;
  path[src] = 1'b1;
  path[16+src] = 1'b1;
  heading = route[1:0];
  for (int unsigned code = 1; code <= 12; code++) begin
    path[link_id(x, y, heading)] = 1'b1;
    move(heading, x, y);
    path[16+y*MeshX+x] = 1'b1;
    if (route[2*code+:2] == 2'd3) begin
      break;
    end
    heading = turned(heading, route[2*code+:2]);
  end
  return path;
endfunction
