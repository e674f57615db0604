// ============================================================================
// coverage_save.cpp : writes the coverage counts of one model
// ============================================================================
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Declared here rather than through the DPI header, whose name follows the
// top module of each build
extern "C" void pk_coverage_write(const char* name);

// The scope names the model that calls, because every test builds its own
// context and the counts belong to that context. A test that builds several
// models in turn writes one file per model, numbered from the second on, so
// that a later model does not overwrite the counts of an earlier one.
void pk_coverage_write(const char* name) {
  static int  written   = 0;
  const char* directory = std::getenv("PK_COVERAGE_DIR");
  std::string file      = name;
  if (written++ > 0) {
    std::string::size_type dot = file.rfind(".dat");
    file.insert(dot == std::string::npos ? file.size() : dot, "." + std::to_string(written));
  }
  std::string path = std::string(directory && *directory ? directory : ".") + "/" + file;
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  scope->contextp()->coveragep()->write(path);
}
