#pragma once

#include <sys/types.h>

#include <cstdint>
#include <functional>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

namespace sar_cases {

struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// one line of a case list: name, seed, key=value parameters and plusargs
struct Case {
  std::string name;
  uint64_t seed = 1;
  std::map<std::string, std::string> params;
  std::vector<std::string> plusargs;

  bool has(const std::string& key) const { return params.count(key) != 0; }
  std::string text(const std::string& key, const std::string& fallback) const;
  int64_t integer(const std::string& key, int64_t fallback) const;
  double real(const std::string& key, double fallback) const;
  std::string line() const;
};

bool parse_case(const std::string& line, Case* out, std::string* why);

// command-line words KEY=VALUE and +PLUSARG, added to every case
void add_extra(const std::vector<std::string>& extra, Case* c);

struct Command {
  std::string test;
  std::string list;
  std::string only;
  std::string logs = "logs";
  uint64_t seed = 1;
  int jobs = 1;
  bool names = false;
  bool stop = false;
  std::vector<std::string> extra;
};

bool parse_command(int argc, char** argv, Command* out);

// exit codes of a case process
enum Verdict : int { kPass = 0, kFail = 1, kNotChecked = 2 };

struct Finished {
  Case test;
  std::string log;
  int status = 0;
  bool timed_out = false;
  int timeout = 0;
};

// a case key timeout=N overrides the runner's seconds, and 0 lets a case run without a limit
struct Runner {
  std::string label;
  int timeout = 600;
  bool count_unchecked = false;
  std::function<int(const Case&)> run;
  std::function<Verdict(const Finished&)> report;
};

// the PASS and FAIL lines of a finished case, with the lines of its log that start with keep
Verdict report_case(const Finished& done, const std::string& keep);

int run_list(const Runner& runner, const Command& command);

}  // namespace sar_cases
