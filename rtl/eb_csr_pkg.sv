package eb_csr_pkg;
  import eb_pkg::*;

  localparam int unsigned MapW = 12;
  localparam int unsigned IndexW = IrqIdW;
  localparam int unsigned IrqPairLsb = 8;

  typedef logic [ApbDataW-1:0] csr_word_t;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegConfig,
    RegLock,
    RegPairCtrl,
    RegPairBudget,
    RegPairWeight,
    RegPairCredits,
    RegPairLineLimit,
    RegPairBorrow,
    RegPairHeadroom,
    RegPairTimeout,
    RegPairStatus,
    RegPairCommits,
    RegPairRollbacks,
    RegPairDrainedLo,
    RegPairDrainedHi,
    RegFwBase,
    RegFwLimit,
    RegFwAllow,
    RegFwAttr,
    RegIrqRoute,
    RegInject,
    RegRas
  } csr_reg_e;

endpackage
