// imp_bscan standalone over the JTAG driver: the scenarios of ib_scenarios.h against
// the reference model in lockstep, in the default configuration (top_bscan) or the
// second one (top_bscan_alt, built with IB_CONFIG_ALT and the matching -G values).
#include "Vimp_bscan.h"
#include "ib_bench.h"
#include "ib_model.h"
#include "ib_scenarios.h"

int main(int argc, char** argv) {
#ifdef IB_CONFIG_ALT
  ib::Bench<Vimp_bscan> bench(argc, argv, "top_bscan_alt", ib::Config::alternate());
#else
  ib::Bench<Vimp_bscan> bench(argc, argv, "top_bscan", ib::Config::standard());
#endif
  bench.start();
  ib::Scenarios<Vimp_bscan> scenarios(bench);
  scenarios.run();
  return bench.finish();
}
