// ============================================================================
// main.cpp : test runner, one test by name and seed
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "harness.h"
#include "tests.h"

namespace {

std::string plusarg(int argc, char** argv, const char* name) {
  std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], prefix.c_str(), prefix.size()) == 0) return argv[i] + prefix.size();
  }
  return "";
}

}  // namespace

int main(int argc, char** argv) {
  std::string name = plusarg(argc, argv, "test");
  std::string seed = plusarg(argc, argv, "seed");

  if (name.empty() || name == "list") {
    for (const auto& test : pk::tests()) std::printf("%s\n", test.name);
    for (const auto& test : pk::ref_tests()) std::printf("%s\n", test.name);
    for (const auto& test : pk::hold_tests()) std::printf("%s\n", test.name);
    for (const auto& test : pk::cfg_tests()) std::printf("%s\n", test.name);
    for (const auto& test : pk::win_tests()) std::printf("%s\n", test.name);
    for (const auto& test : pk::end_tests()) std::printf("%s\n", test.name);
    for (const auto& test : pk::acc_tests()) std::printf("%s\n", test.name);
    return name.empty() ? 2 : 0;
  }
  const pk::TestInfo* test = pk::find_test(name);
  for (const auto& entry : pk::ref_tests()) {
    if (!test && name == entry.name) test = &entry;
  }
  for (const auto& entry : pk::hold_tests()) {
    if (!test && name == entry.name) test = &entry;
  }
  for (const auto& entry : pk::cfg_tests()) {
    if (!test && name == entry.name) test = &entry;
  }
  for (const auto& entry : pk::win_tests()) {
    if (!test && name == entry.name) test = &entry;
  }
  for (const auto& entry : pk::end_tests()) {
    if (!test && name == entry.name) test = &entry;
  }
  for (const auto& entry : pk::acc_tests()) {
    if (!test && name == entry.name) test = &entry;
  }
  if (!test) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 2;
  }

  // Rule-breaking tests switch off the checker's controller rules. Stray or
  // missing write data also leaves the codec's write CRC queue to flush or
  // underflow, which its checker then allows.
  std::vector<const char*> args(argv, argv + argc);
  if (test->breaks_controller_rules) args.push_back("+pk_chk_ctrl_off");
  if (test->breaks_write_rules) args.push_back("+pk_cod_wq_err_ok");
  pk::set_command_args(static_cast<int>(args.size()), args.data());

  pk::TestArgs run;
  run.name           = name;
  run.seed           = seed.empty() ? 1 : std::strtoull(seed.c_str(), nullptr, 0);
  std::string soak   = plusarg(argc, argv, "soak");
  if (!soak.empty()) run.soak = std::strtoll(soak.c_str(), nullptr, 0);
  std::string code = plusarg(argc, argv, "code");
  if (!code.empty()) pk::LineCode::set_path(code);

  std::printf("TEST %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(run.seed));
  if (run.soak > 0) std::printf("NOTE %s: soak shortened to %lld\n", name.c_str(),
                                static_cast<long long>(run.soak));
  int errors = pk::run_test(*test, run);
  if (run.soak > 0 && !pk::soak_length_read()) {
    std::printf("FAIL %s: +soak given to a test without a soak\n", name.c_str());
    ++errors;
  }
  if (errors == 0) {
    std::printf("PASS %s seed %llu\n", name.c_str(), static_cast<unsigned long long>(run.seed));
    return 0;
  }
  std::printf("FAIL %s seed %llu: %d errors\n", name.c_str(),
              static_cast<unsigned long long>(run.seed), errors);
  return 1;
}
