// Desenzano-TLB shared definitions

`ifndef DZ_DEFS_VH
`define DZ_DEFS_VH

// Address widths
`define DZ_VA_W 64
`define DZ_PA_W 56
`define DZ_GPA_W 59
`define DZ_RSP_GPA_W 64
`define DZ_PPN_W 44
`define DZ_VPN_W 47
`define DZ_OFFSET_W 12
`define DZ_ASID_W 16
`define DZ_VMID_W 14
`define DZ_DOMAIN_W 3
`define DZ_XLEN 64

// Cluster indices
`define DZ_PORT_W 4
`define DZ_SLOT_W 2
`define DZ_SLICE_W 2
`define DZ_CORE_W 3
`define DZ_AXI_ID_W 2
`define DZ_AXI_DATA_W 64
`define DZ_APB_ADDR_W 12
`define DZ_APB_DATA_W 32

// Access types
`define DZ_ACC_W 2
`define DZ_ACC_FETCH 2'd0
`define DZ_ACC_LOAD 2'd1
`define DZ_ACC_STORE 2'd2
`define DZ_ACC_AMO 2'd3

// Privilege levels
`define DZ_PRIV_W 2
`define DZ_PRIV_U 2'd0
`define DZ_PRIV_S 2'd1
`define DZ_PRIV_M 2'd3

// Fault kinds
`define DZ_FAULT_W 2
`define DZ_FAULT_NONE 2'd0
`define DZ_FAULT_PAGE 2'd1
`define DZ_FAULT_ACCESS 2'd2
`define DZ_FAULT_GUEST 2'd3

// Page sizes
`define DZ_SIZE_W 3
`define DZ_SIZE_4K 3'd0
`define DZ_SIZE_64K 3'd1
`define DZ_SIZE_2M 3'd2
`define DZ_SIZE_1G 3'd3
`define DZ_SIZE_512G 3'd4
`define DZ_SIZE_256T 3'd5

// Svpbmt types
`define DZ_PBMT_W 2
`define DZ_PBMT_PMA 2'd0
`define DZ_PBMT_NC 2'd1
`define DZ_PBMT_IO 2'd2
`define DZ_PBMT_RSVD 2'd3

// satp, vsatp and hgatp fields
`define DZ_ATP_MODE_HI 63
`define DZ_ATP_MODE_LO 60
`define DZ_ATP_ASID_HI 59
`define DZ_ATP_ASID_LO 44
`define DZ_ATP_VMID_HI 57
`define DZ_ATP_VMID_LO 44
`define DZ_ATP_PPN_HI 43
`define DZ_ATP_PPN_LO 0
`define DZ_MODE_W 4
`define DZ_MODE_BARE 4'd0
`define DZ_MODE_SV39 4'd8
`define DZ_MODE_SV48 4'd9
`define DZ_MODE_SV57 4'd10

// Page-table levels: 0 holds 4 KiB leaves, 4 the Sv57 root
`define DZ_LEVEL_W 3

// PTE fields
`define DZ_PTE_V 0
`define DZ_PTE_R 1
`define DZ_PTE_W 2
`define DZ_PTE_X 3
`define DZ_PTE_U 4
`define DZ_PTE_G 5
`define DZ_PTE_A 6
`define DZ_PTE_D 7
`define DZ_PTE_RSW_HI 9
`define DZ_PTE_RSW_LO 8
`define DZ_PTE_PPN_HI 53
`define DZ_PTE_PPN_LO 10
`define DZ_PTE_RSVD_HI 60
`define DZ_PTE_RSVD_LO 54
`define DZ_PTE_PBMT_HI 62
`define DZ_PTE_PBMT_LO 61
`define DZ_PTE_N 63

// Leaf permissions carried with a translation: {D, U, X, W, R}
`define DZ_PERM_W 5
`define DZ_PERM_R 0
`define DZ_PERM_W_BIT 1
`define DZ_PERM_X 2
`define DZ_PERM_U 3
`define DZ_PERM_D 4

// G-stage permissions of a combined entry: {D, X, W, R}
`define DZ_GPERM_W 4
`define DZ_GPERM_R 0
`define DZ_GPERM_W_BIT 1
`define DZ_GPERM_X 2
`define DZ_GPERM_D 3

// Context of a core, from the context channel
`define DZ_CTX_SATP_LO 0
`define DZ_CTX_SATP_HI 63
`define DZ_CTX_VSATP_LO 64
`define DZ_CTX_VSATP_HI 127
`define DZ_CTX_HGATP_LO 128
`define DZ_CTX_HGATP_HI 191
`define DZ_CTX_SUM 192
`define DZ_CTX_MXR 193
`define DZ_CTX_VSUM 194
`define DZ_CTX_VMXR 195
`define DZ_CTX_MADUE 196
`define DZ_CTX_MPBMTE 197
`define DZ_CTX_HADUE 198
`define DZ_CTX_HPBMTE 199
`define DZ_CTX_DOMAIN_LO 200
`define DZ_CTX_DOMAIN_HI 202
`define DZ_CTX_W 203

// Context snapshot carried with every miss, holding only the fields its translation reads
// The stage-1 address translation register is satp at V=0 and vsatp at V=1, the G-stage fields are
// zero at V=0, and the low DZ_SNAP_ATP_W bits are those of the address translation registers.
`define DZ_SNAP_S1_ATP_LO 0
`define DZ_SNAP_S1_ATP_HI 63
`define DZ_SNAP_G_ROOT_LO 64
`define DZ_SNAP_G_ROOT_HI 105
`define DZ_SNAP_G_VMID_LO 106
`define DZ_SNAP_G_VMID_HI 119
`define DZ_SNAP_G_MODE_LO 120
`define DZ_SNAP_G_MODE_HI 123
`define DZ_SNAP_S1_SUM 124
`define DZ_SNAP_S1_MXR 125
`define DZ_SNAP_G_MXR 126
`define DZ_SNAP_S1_ADUE 127
`define DZ_SNAP_S1_PBMTE 128
`define DZ_SNAP_G_ADUE 129
`define DZ_SNAP_G_PBMTE 130
`define DZ_SNAP_DOMAIN_LO 131
`define DZ_SNAP_DOMAIN_HI 133
`define DZ_SNAP_W 134
`define DZ_SNAP_ATP_W 124

// Fence types
`define DZ_FENCE_TYPE_W 2
`define DZ_FENCE_SFENCE 2'd0
`define DZ_FENCE_HVVMA 2'd1
`define DZ_FENCE_HGVMA 2'd2

// L2 pipeline operations
`define DZ_L2_OP_W 3
`define DZ_L2_OP_FENCE 3'd0
`define DZ_L2_OP_DONE 3'd1
`define DZ_L2_OP_REPLAY 3'd2
`define DZ_L2_OP_REQ 3'd3
`define DZ_L2_OP_SWEEP 3'd4

// Walk step events
`define DZ_WALK_EVENT_W 2
`define DZ_WALK_EVENT_START 2'd0
`define DZ_WALK_EVENT_PTE 2'd1
`define DZ_WALK_EVENT_TRANSLATE 2'd2

// Walk step actions
`define DZ_WALK_ACTION_W 3
`define DZ_WALK_ACTION_READ 3'd0
`define DZ_WALK_ACTION_ATOMIC 3'd1
`define DZ_WALK_ACTION_DONE 3'd2
`define DZ_WALK_ACTION_TRANSLATE 3'd3
`define DZ_WALK_ACTION_S1_START 3'd4

// Purposes of a G-stage translation
`define DZ_WALK_PURPOSE_W 2
`define DZ_WALK_PURPOSE_PTE 2'd0
`define DZ_WALK_PURPOSE_UPDATE 2'd1
`define DZ_WALK_PURPOSE_FINAL 2'd2

// Fence epoch carried with every miss
`define DZ_EPOCH_W 5

// Fence page counts: 16 bits at the ports, at most 16 pages inside
`define DZ_FENCE_PAGES_W 16
`define DZ_FENCE_RANGE_W 5
`define DZ_FENCE_RANGE_MAX 16

// AXI encodings
`define DZ_AXI_RESP_OKAY 2'b00
`define DZ_AXI_RESP_EXOKAY 2'b01
`define DZ_AXI_RESP_SLVERR 2'b10
`define DZ_AXI_RESP_DECERR 2'b11
`define DZ_AXI_BURST_INCR 2'b01
`define DZ_AXI_BURST_WRAP 2'b10
`define DZ_AXI_ATOP_NONE 6'b000000
`define DZ_AXI_ATOP_COMPARE 6'b110001

// APB register offsets
`define DZ_REG_ID 12'h000
`define DZ_REG_VERSION 12'h004
`define DZ_REG_BUILD 12'h008
`define DZ_REG_SIZES 12'h00C
`define DZ_REG_CTRL 12'h010
`define DZ_REG_STATUS 12'h014
`define DZ_REG_DOMAIN_BASE 12'h020
`define DZ_REG_PARITY_COUNT 12'h040
`define DZ_REG_PARITY_LOG 12'h044
`define DZ_REG_COUNTER_BASE 12'h100
`define DZ_ID_VALUE 32'h445A_544C
`define DZ_VERSION_VALUE 32'h0001_0000

// Performance counter indices
`define DZ_CNT_LOOKUPS 0
`define DZ_CNT_HITS 1
`define DZ_CNT_WALKS 2
`define DZ_CNT_PTE_READS 3
`define DZ_CNT_AD_RETRIES 4
`define DZ_CNT_FENCES 5
`define DZ_CNT_SWEEPS 6
`define DZ_CNT_NUM 7

`endif
