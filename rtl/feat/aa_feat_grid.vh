// Cell coordinates, included inside a module body

// Coordinate u of a cell
function automatic integer aa_feat_cell_u;
  input integer cell_index;
  integer row;
  integer col;
  integer index;
  begin
    aa_feat_cell_u = 0;
    index = 0;
    for (row = 0; row < 8; row = row + 1) begin
      for (col = 0; col < 8; col = col + 1) begin
        if ((col - row >= -4) && (col - row <= 3)) begin
          if (index == cell_index) begin
            aa_feat_cell_u = col;
          end
          index = index + 1;
        end
      end
    end
  end
endfunction

// Coordinate v of a cell
function automatic integer aa_feat_cell_v;
  input integer cell_index;
  integer row;
  integer col;
  integer index;
  begin
    aa_feat_cell_v = 0;
    index = 0;
    for (row = 0; row < 8; row = row + 1) begin
      for (col = 0; col < 8; col = col + 1) begin
        if ((col - row >= -4) && (col - row <= 3)) begin
          if (index == cell_index) begin
            aa_feat_cell_v = row;
          end
          index = index + 1;
        end
      end
    end
  end
endfunction
