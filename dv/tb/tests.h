// ============================================================================
// tests.h : test registry
// ============================================================================
#ifndef PK_TB_TESTS_H
#define PK_TB_TESTS_H

#include <cstdint>
#include <string>
#include <vector>

namespace pk {

class Harness;

struct TestArgs {
  std::string name;
  uint64_t    seed   = 1;
  int64_t     soak   = 0;  // from +soak=N, 0 for the test's own length
};

// A test returns its error count
using TestFunction = int (*)(const TestArgs&);

struct TestInfo {
  const char*  name;
  TestFunction function;
  bool         breaks_controller_rules;
  bool         breaks_write_rules = false;  // write data without its WR, or the reverse
};

const std::vector<TestInfo>& tests();
const std::vector<TestInfo>& upd_tests();
const std::vector<TestInfo>& trk_tests();
const std::vector<TestInfo>& eye_tests();
const std::vector<TestInfo>& reg_tests();
const std::vector<TestInfo>& cov_tests();
const std::vector<TestInfo>& ref_tests();
const std::vector<TestInfo>& hold_tests();
const std::vector<TestInfo>& cfg_tests();
const std::vector<TestInfo>& win_tests();
const std::vector<TestInfo>& end_tests();
const std::vector<TestInfo>& acc_tests();
const TestInfo*              find_test(const std::string& name);
int                          run_test(const TestInfo& test, const TestArgs& args);

// Soak length of a run in the test's own unit (clocks, updates, or bursts a
// point of an eye scan), the full length unless the run gives +soak=N. A
// run given +soak=N fails if its test has no soak.
int64_t soak_length(const TestArgs& args, int64_t full);
bool    soak_length_read();

void set_command_args(int argc, const char** argv);

}  // namespace pk

#endif
