#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// one file per test, so that tests running side by side never share one
extern "C" void dfh_cov_write(const char* test) {
  const char* dir = std::getenv("DFH_COVERAGE_DIR");
  std::string name = dir ? std::string(dir) + "/" + test + ".dat"
                         : Verilated::threadContextp()->coverageFilename();
  Verilated::threadContextp()->coveragep()->write(name);
}
