#include <cstdio>
#include <string>

#include "../../common/case_runner.h"
#include "bench.h"

using bpd_top::Bench;
using bpd_top::Case;

namespace {

int run_case(const Case& c) {
  auto& registry = bpd_top::test_registry();
  auto it = registry.find(c.name);
  const auto seed = static_cast<unsigned long long>(c.seed);
  if (it == registry.end()) {
    std::printf("FAIL %s %llu: no such test\n", c.name.c_str(), seed);
    return 1;
  }
  std::printf("test: %s, check type %d\n", c.line().c_str(), bpd_top::kCheckType);
  std::fflush(stdout);
  bool pass = false;
  std::string first;
  try {
    Bench bench(c);
    try {
      it->second(bench);
    } catch (const bpd_top::Failure& failure) {
      bench.errors.insert(bench.errors.begin(), failure.what());
      std::printf("error: %s\n", failure.what());
    }
    pass = bench.finish();
    if (!pass) first = bench.errors.front();
  } catch (const std::exception& failure) {
    first = failure.what();
    std::printf("error: %s\n", first.c_str());
  }
  if (pass) {
    std::printf("PASS %s %llu\n", c.name.c_str(), seed);
  } else {
    std::printf("FAIL %s %llu: %s\n", c.name.c_str(), seed, first.c_str());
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
    for (const auto& entry : bpd_top::test_registry()) std::printf("%s\n", entry.first.c_str());
    return 0;
  }
  if (!command.list.empty()) {
    sar_cases::Runner runner;
    runner.label = "bpd top, check type " + std::to_string(bpd_top::kCheckType);
    runner.timeout = 600;
    runner.run = run_case;
    runner.report = [](const sar_cases::Finished& done) {
      return sar_cases::report_case(done, "target ");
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
  return run_case(c);
}
