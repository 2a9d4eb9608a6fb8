// tracker entry states
localparam [4:0] S_IDLE = 5'd0;
localparam [4:0] S_CHAIN = 5'd1;
localparam [4:0] S_ISSUE = 5'd2;
localparam [4:0] S_LOOK = 5'd3;
localparam [4:0] S_PRB = 5'd4;
localparam [4:0] S_PRBW = 5'd5;
localparam [4:0] S_DATA = 5'd6;
localparam [4:0] S_RSV = 5'd7;
localparam [4:0] S_PULL = 5'd8;
localparam [4:0] S_PULLW = 5'd9;
localparam [4:0] S_MWR = 5'd10;
localparam [4:0] S_MWRW = 5'd11;
localparam [4:0] S_RSP = 5'd12;
localparam [4:0] S_ACK = 5'd13;
localparam [4:0] S_EVW = 5'd14;
localparam [4:0] S_UPD = 5'd15;
localparam [4:0] S_UPDW = 5'd16;
localparam [4:0] S_FIN = 5'd17;
localparam [4:0] S_DONE = 5'd18;
localparam [4:0] S_ORD = 5'd19;

// steps of the completion sequence, in order
localparam [2:0] STEP_MWR = 3'd0;
localparam [2:0] STEP_RSP = 3'd1;
localparam [2:0] STEP_ACK = 3'd2;
localparam [2:0] STEP_EVW = 3'd3;
localparam [2:0] STEP_UPD = 3'd4;
