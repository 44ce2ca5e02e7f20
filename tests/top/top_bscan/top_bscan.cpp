// imp_bscan standalone over the JTAG driver: the scenarios of ib_scenarios.h against
// the reference model in lockstep, in the default configuration (top_bscan), the
// second one (top_bscan_alt, built with IB_CONFIG_ALT and the matching -G values), or
// one given by pin counts and a chain-order formula through the wrapper tb_bscan_cfg
// (top_bscan_min and top_bscan_wide, built with the IB_CFG_* values).
#ifdef IB_CFG_NUM_IN
#include "Vtb_bscan_cfg.h"
using Top = Vtb_bscan_cfg;
#else
#include "Vimp_bscan.h"
using Top = Vimp_bscan;
#endif
#include "ib_bench.h"
#include "ib_model.h"
#include "ib_scenarios.h"

int main(int argc, char** argv) {
#if defined(IB_CFG_NUM_IN)
  ib::Bench<Top> bench(argc, argv, IB_CFG_NAME,
                       ib::Config::formula(IB_CFG_NUM_IN, IB_CFG_NUM_OUT, IB_CFG_NUM_OUT_EN,
                                           IB_CFG_NUM_BIDIR, IB_CFG_ORDER_MUL, IB_CFG_ORDER_ADD));
#elif defined(IB_CONFIG_ALT)
  ib::Bench<Top> bench(argc, argv, "top_bscan_alt", ib::Config::alternate());
#else
  ib::Bench<Top> bench(argc, argv, "top_bscan", ib::Config::standard());
#endif
  bench.start();
  ib::Scenarios<Top> scenarios(bench);
  scenarios.run();
  return bench.finish();
}
