// Register regions and sizes shared by the register block modules.
package lst_csr_pkg;

  localparam int unsigned EV_REGS = 18;  // 0x100 to 0x144
  localparam int unsigned TOT_REGS = 13;  // 0x180 to 0x1B0
  localparam int unsigned SEED_COEFS = 12;  // 4 parameters x 3 inputs

  localparam logic [15:0] REG_CONFIG_COPIES = 16'h0020;

  typedef enum logic [3:0] {
    RG_NONE,
    RG_ID,
    RG_IP_VERSION,
    RG_CTRL,
    RG_STATUS,
    RG_COMMIT,
    RG_SCRATCH,
    RG_FIT_CMD,
    RG_CONFIG,
    RG_EV,
    RG_TOT,
    RG_ING,
    RG_FIT_LAYER,
    RG_FIT_GLOBAL,
    RG_FIT_STAGE,
    RG_ENG
  } region_e;

  typedef enum logic [2:0] {
    ENG_ALIGN,
    ENG_MIN_HITS,
    ENG_RZ,
    ENG_SEED,
    ENG_PROJ,
    ENG_MAP
  } eng_region_e;

endpackage
