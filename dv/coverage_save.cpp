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
// context and the counts belong to that context.
void pk_coverage_write(const char* name) {
  const char* directory = std::getenv("PK_COVERAGE_DIR");
  std::string path = std::string(directory && *directory ? directory : ".") + "/" + name;
  const VerilatedScope* scope = static_cast<const VerilatedScope*>(svGetScope());
  scope->contextp()->coveragep()->write(path);
}
