// Writes the coverage counts of the running model into the test's own folder
#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void lm_coverage_write_file() {
  const char *folder = std::getenv("LM_TEST_DIR");
  const std::string path = std::string(folder ? folder : ".") + "/coverage.dat";
  Verilated::threadContextp()->coveragep()->write(path);
}
