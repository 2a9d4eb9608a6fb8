module vhn_secded_dec #(
    parameter integer DATA_W  = 30,
    parameter integer CHECK_W = 7
) (
    data,
    check,
    data_out,
    cerr,
    uerr
);

  input wire [DATA_W-1:0] data;
  input wire [CHECK_W-1:0] check;
  output wire [DATA_W-1:0] data_out;
  output wire cerr;
  output wire uerr;

  localparam integer HAM_W = CHECK_W - 1;
  localparam integer LAST_POS = DATA_W + HAM_W;

  function automatic integer data_pos;
    input integer index;
    integer pos;
    integer count;
    begin
      pos   = 2;
      count = -1;
      while (count < index) begin
        pos = pos + 1;
        if ((pos & (pos - 1)) != 0) begin
          count = count + 1;
        end
      end
      data_pos = pos;
    end
  endfunction

  function automatic [DATA_W-1:0] column_mask;
    input integer bit_index;
    integer i;
    begin
      column_mask = {DATA_W{1'b0}};
      for (i = 0; i < DATA_W; i = i + 1) begin
        column_mask[i] = ((data_pos(i) >> bit_index) & 1) != 0;
      end
    end
  endfunction

  // syndrome and overall parity
  wire [HAM_W-1:0] syndrome;
  wire parity = (^data) ^ (^check);

  genvar j;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = column_mask(j);
      assign syndrome[j] = (^(data & MASK)) ^ check[j];
    end
  endgenerate

  // correction
  genvar d;
  generate
    for (d = 0; d < DATA_W; d = d + 1) begin : g_fix
      localparam integer POS = data_pos(d);
      assign data_out[d] = data[d] ^ (parity && (syndrome == POS[HAM_W-1:0]));
    end
  endgenerate

  // a syndrome past the last position cannot come from one flipped bit, unless it names a check bit
  wire syndrome_zero = (syndrome == {HAM_W{1'b0}});
  wire syndrome_check = ((syndrome & (syndrome - 1'b1)) == {HAM_W{1'b0}});
  wire syndrome_range = ({1'b0, syndrome} <= LAST_POS[HAM_W:0]) || syndrome_check;

  assign cerr = parity && syndrome_range;
  assign uerr = (!parity && !syndrome_zero) || (parity && !syndrome_range);

endmodule
