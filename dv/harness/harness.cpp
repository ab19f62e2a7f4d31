#include <cstdio>
#include <string>

#include "../common/case_runner.h"
#include "bench.h"

using top::Bench;
using top::Case;

namespace {

int run_case(const Case& c) {
  auto& registry = top::test_registry();
  auto it = registry.find(c.name);
  if (it == registry.end()) {
    std::printf("FAIL %s %llu: no such test\n", c.name.c_str(),
                static_cast<unsigned long long>(c.seed));
    return 1;
  }
  std::printf("test: %s\n", c.line().c_str());
  std::fflush(stdout);
  bool pass = false;
  std::string first_error;
  try {
    Bench bench(c);
    try {
      it->second(bench);
    } catch (const top::Failure& failure) {
      bench.fail(failure.what());
    }
    pass = bench.finish();
    if (!pass) first_error = bench.board.errors.front();
  } catch (const std::exception& failure) {
    first_error = failure.what();
    std::printf("error: %s\n", first_error.c_str());
  }
  // a planted fault must be found
  if (c.integer("expect_fail", 0)) {
    std::printf("note: the case expects a failure and %s\n", pass ? "saw none" : "saw one");
    if (pass) first_error = "no failure seen";
    pass = !pass;
  }
  if (pass) {
    std::printf("PASS %s %llu\n", c.name.c_str(), static_cast<unsigned long long>(c.seed));
  } else {
    std::printf("FAIL %s %llu: %s\n", c.name.c_str(), static_cast<unsigned long long>(c.seed),
                first_error.c_str());
  }
  std::fflush(stdout);
  return pass ? 0 : 1;
}

void usage() {
  std::printf(
      "usage: sim --test NAME [--seed N] [KEY=VALUE ...] [+PLUSARG ...]\n"
      "       sim --list FILE [--jobs N] [--only REGEX] [--logs DIR] [KEY=VALUE ...]\n"
      "       sim --tests\n");
}

}  // namespace

int main(int argc, char** argv) {
  sar_cases::Command command;
  if (!sar_cases::parse_command(argc, argv, &command)) {
    usage();
    return 2;
  }
  if (command.names) {
    for (const auto& entry : top::test_registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  if (!command.list.empty()) {
    sar_cases::Runner runner;
    runner.label = "top";
    runner.timeout = 3000;
    runner.run = run_case;
    runner.report = [](const sar_cases::Finished& done) {
      return sar_cases::report_case(done, "figure: ");
    };
    return sar_cases::run_list(runner, command);
  }
  if (command.test.empty()) {
    usage();
    return 2;
  }
  Case c;
  c.name = command.test;
  c.seed = command.seed;
  sar_cases::add_extra(command.extra, &c);
  int rc = run_case(c);
  std::printf("top: %d passed, %d failed\n", rc ? 0 : 1, rc ? 1 : 0);
  return rc;
}
