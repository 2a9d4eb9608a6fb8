// probe-filter entry: tag, state, owner and sharer vector, then SECDED check bits

localparam integer PF_WAYS = 16;
localparam integer PF_WAY_W = 4;
localparam integer PF_BANKS = 4;
localparam integer PF_BANK_W = 2;

// probe-filter states; the all-zero code is an invalid way
localparam [1:0] PFS_I = 2'd0;
localparam [1:0] PFS_EM = 2'd1;
localparam [1:0] PFS_O = 2'd2;
localparam [1:0] PFS_S = 2'd3;

// entry fields; the tag sits on top and is as wide as the local line address above the set index
localparam integer PFE_SHARERS_LSB = 0;
localparam integer PFE_SHARERS_W = 8;
localparam integer PFE_OWNER_LSB = 8;
localparam integer PFE_OWNER_W = 3;
localparam integer PFE_STATE_LSB = 11;
localparam integer PFE_STATE_W = 2;
localparam integer PFE_TAG_LSB = 13;
localparam integer PFE_ECC_W = 7;

// lookup and update operations from the tracker
localparam [1:0] PFOP_LOOKUP = 2'd0;
localparam [1:0] PFOP_LOOKUP_ALLOC = 2'd1;
localparam [1:0] PFOP_UPDATE = 2'd2;
localparam [1:0] PFOP_SWEEP = 2'd3;

// lookup result
localparam [1:0] PFR_HIT = 2'd0;
localparam [1:0] PFR_MISS = 2'd1;
localparam [1:0] PFR_EVICT = 2'd2;
localparam [1:0] PFR_REPLAY = 2'd3;
