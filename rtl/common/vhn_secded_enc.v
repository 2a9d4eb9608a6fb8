module vhn_secded_enc #(
    parameter integer DATA_W  = 30,
    parameter integer CHECK_W = 7
) (
    data,
    check
);

  input wire [DATA_W-1:0] data;
  output wire [CHECK_W-1:0] check;

  localparam integer HAM_W = CHECK_W - 1;

  // codeword position of data bit index: positions that are powers of two hold check bits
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

  wire [HAM_W-1:0] hamming;

  genvar j;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = column_mask(j);
      assign hamming[j] = ^(data & MASK);
    end
  endgenerate

  // overall parity over data and hamming bits
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
