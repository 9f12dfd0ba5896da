// L2 hit permission check

`include "dz_defs.vh"

module dz_l2_perm (
    input  wire [  `DZ_ACC_W-1:0] access,
    input  wire [ `DZ_PRIV_W-1:0] priv,
    input  wire                   virt,
    input  wire                   s1bare,
    input  wire                   s1_sum,
    input  wire                   s1_mxr,
    input  wire                   g_mxr,
    input  wire [ `DZ_PERM_W-1:0] perm,
    input  wire [`DZ_GPERM_W-1:0] gperm,
    output wire                   allowed
);

  wire fetch = access == `DZ_ACC_FETCH;
  wire load = access == `DZ_ACC_LOAD;
  wire write = (access == `DZ_ACC_STORE) || (access == `DZ_ACC_AMO);

  // Check stage-1 privilege and access
  wire user_page = perm[`DZ_PERM_U];
  wire s1_priv_ok = (priv == `DZ_PRIV_U) ? user_page : (!user_page || (s1_sum && !fetch));
  wire s1_access_ok = (fetch && perm[`DZ_PERM_X]) ||
      (load && (perm[`DZ_PERM_R] || (s1_mxr && perm[`DZ_PERM_X]))) ||
      (write && perm[`DZ_PERM_W_BIT] && perm[`DZ_PERM_D]);
  wire s1_ok = s1bare || (s1_priv_ok && s1_access_ok);

  // Check G-stage access
  wire g_ok = !virt || (fetch && gperm[`DZ_GPERM_X]) ||
      (load && (gperm[`DZ_GPERM_R] || (g_mxr && gperm[`DZ_GPERM_X]))) ||
      (write && gperm[`DZ_GPERM_W_BIT] && gperm[`DZ_GPERM_D]);

  assign allowed = s1_ok && g_ok;

endmodule
