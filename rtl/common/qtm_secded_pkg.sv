// SECDED code over 256 data bits and a 9-bit word address

package qtm_secded_pkg;

  localparam int unsigned SecdedDataWidth = 256;
  localparam int unsigned SecdedAddrWidth = 9;
  localparam int unsigned SecdedCheckWidth = 10;

  typedef logic [SecdedCheckWidth-1:0] column_t;
  typedef logic [SecdedDataWidth-1:0][SecdedCheckWidth-1:0] data_columns_t;
  typedef logic [SecdedCheckWidth-1:0][SecdedDataWidth-1:0] data_rows_t;
  typedef logic [SecdedCheckWidth-1:0][SecdedAddrWidth-1:0] addr_rows_t;

  function automatic int unsigned weight(input column_t value);
    int unsigned count = 0;
    for (int i = 0; i < SecdedCheckWidth; i++) begin
      count += value[i];
    end
    return count;
  endfunction

  // Data columns have odd weight: all 120 of weight three, then 68 complementary pairs of weight
  // five. A pair adds one to every row, so all check bits get XOR trees of the same depth.
  function automatic data_columns_t data_columns();
    data_columns_t columns;
    int unsigned   count = 0;
    for (int value = 0; value < (1 << SecdedCheckWidth); value++) begin
      if (weight(column_t'(value)) == 3) begin
        columns[count] = column_t'(value);
        count++;
      end
    end
    for (int value = 0; value < (1 << (SecdedCheckWidth - 1)); value++) begin
      if (count < SecdedDataWidth && weight(column_t'(value)) == 5) begin
        columns[count]   = column_t'(value);
        columns[count+1] = ~column_t'(value);
        count += 2;
      end
    end
    return columns;
  endfunction

  // Address columns have even weight and are independent, so any address fault gives a nonzero
  // even syndrome and decodes as uncorrectable.
  function automatic column_t addr_column(input int unsigned bit_index);
    return column_t'(1) | (column_t'(1) << (bit_index + 1));
  endfunction

  function automatic data_rows_t data_rows(input data_columns_t columns);
    data_rows_t rows;
    for (int r = 0; r < SecdedCheckWidth; r++) begin
      for (int j = 0; j < SecdedDataWidth; j++) begin
        rows[r][j] = columns[j][r];
      end
    end
    return rows;
  endfunction

  function automatic addr_rows_t addr_rows();
    addr_rows_t rows;
    for (int r = 0; r < SecdedCheckWidth; r++) begin
      for (int k = 0; k < SecdedAddrWidth; k++) begin
        rows[r][k] = addr_column(k) [r];
      end
    end
    return rows;
  endfunction

endpackage
