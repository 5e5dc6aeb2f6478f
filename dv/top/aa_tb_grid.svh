// Cell grid of the testbench

int cell_u[CELLS];
int cell_v[CELLS];
int cell_at[8][8];

// Number the cells row by row
function automatic void grid_init();
  int index = 0;
  for (int v = 0; v < 8; v++) begin
    for (int u = 0; u < 8; u++) cell_at[u][v] = -1;
  end
  for (int v = 0; v < 8; v++) begin
    for (int u = (v > 4 ? v - 4 : 0); u <= (v + 3 < 7 ? v + 3 : 7); u++) begin
      cell_u[index] = u;
      cell_v[index] = v;
      cell_at[u][v] = index;
      index++;
    end
  end
endfunction

// Cell at (u, v), or -1 off the grid
function automatic int cell_index(int u, int v);
  if (u < 0 || u > 7 || v < 0 || v > 7) return -1;
  return cell_at[u][v];
endfunction

// Default hexagonal neighbors of a cell_number
function automatic void neighbors(int cell_number, ref int list[$]);
  int du[6] = '{1, -1, 0, 0, 1, -1};
  int dv[6] = '{0, 0, 1, -1, 1, -1};
  list.delete();
  for (int k = 0; k < 6; k++) begin
    int other = cell_index(cell_u[cell_number] + du[k], cell_v[cell_number] + dv[k]);
    if (other >= 0) list.push_back(other);
  end
endfunction

// Cell code from exponent and mantissa
function automatic bit [6:0] cell_code(int exponent, int mantissa);
  return {exponent[3:0], mantissa[2:0]};
endfunction
