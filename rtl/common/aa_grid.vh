// Cell grid geometry, included inside a module body

// Coordinate u of a cell
function automatic integer aa_cell_u;
  input integer cell_index;
  integer row;
  integer col;
  integer index;
  begin
    aa_cell_u = 0;
    index = 0;
    for (row = 0; row < 8; row = row + 1) begin
      for (col = 0; col < 8; col = col + 1) begin
        if ((col - row >= -4) && (col - row <= 3)) begin
          if (index == cell_index) begin
            aa_cell_u = col;
          end
          index = index + 1;
        end
      end
    end
  end
endfunction

// Coordinate v of a cell
function automatic integer aa_cell_v;
  input integer cell_index;
  integer row;
  integer col;
  integer index;
  begin
    aa_cell_v = 0;
    index = 0;
    for (row = 0; row < 8; row = row + 1) begin
      for (col = 0; col < 8; col = col + 1) begin
        if ((col - row >= -4) && (col - row <= 3)) begin
          if (index == cell_index) begin
            aa_cell_v = row;
          end
          index = index + 1;
        end
      end
    end
  end
endfunction

// Default neighbor row of a cell on the hexagonal grid
function automatic [47:0] aa_hex_row;
  input integer cell_index;
  integer other;
  integer du;
  integer dv;
  begin
    aa_hex_row = 48'd0;
    for (other = 0; other < 48; other = other + 1) begin
      du = aa_cell_u(other) - aa_cell_u(cell_index);
      dv = aa_cell_v(other) - aa_cell_v(cell_index);
      if (((du == 1 || du == -1) && dv == 0) || (du == 0 && (dv == 1 || dv == -1)) ||
          (du == dv && (du == 1 || du == -1))) begin
        aa_hex_row[other] = 1'b1;
      end
    end
  end
endfunction
