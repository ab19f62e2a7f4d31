#include <fcntl.h>
#include <signal.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <regex>
#include <string>
#include <thread>
#include <vector>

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

struct Job {
  Case c;
  pid_t pid = 0;
  std::string log;
  std::chrono::steady_clock::time_point start;
  int timeout = 0;
};

std::string log_name(const std::string& dir, const Case& c, int line) {
  return dir + "/" + std::to_string(line) + "_" + c.name + "_" + std::to_string(c.seed) + ".log";
}

// prints the lines of a finished child that belong in the summary
bool report_child(const Job& job, int status, bool timed_out) {
  std::ifstream in(job.log);
  std::string line;
  std::string verdict;
  std::vector<std::string> lines;
  int errors = 0;
  while (std::getline(in, line)) {
    if (line.rfind("figure: ", 0) == 0) lines.push_back(line);
    if (line.rfind("error: ", 0) == 0 && errors++ < 5) lines.push_back("  " + line);
    if (line.rfind("PASS ", 0) == 0 || line.rfind("FAIL ", 0) == 0) verdict = line;
  }
  bool pass = !timed_out && WIFEXITED(status) && WEXITSTATUS(status) == 0 &&
              verdict.rfind("PASS ", 0) == 0;
  std::string seed = std::to_string(job.c.seed);
  if (pass) {
    std::printf("PASS %s %s\n", job.c.name.c_str(), seed.c_str());
  } else if (timed_out) {
    std::printf("FAIL %s %s: no result after %d s, log %s\n", job.c.name.c_str(), seed.c_str(),
                job.timeout, job.log.c_str());
  } else if (verdict.rfind("FAIL ", 0) == 0) {
    std::printf("%s (log %s)\n", verdict.c_str(), job.log.c_str());
  } else if (WIFSIGNALED(status)) {
    std::printf("FAIL %s %s: ended by signal %d, log %s\n", job.c.name.c_str(), seed.c_str(),
                WTERMSIG(status), job.log.c_str());
  } else {
    std::printf("FAIL %s %s: no verdict, exit %d, log %s\n", job.c.name.c_str(), seed.c_str(),
                WIFEXITED(status) ? WEXITSTATUS(status) : -1, job.log.c_str());
  }
  for (const auto& text : lines) {
    if (!pass || text.rfind("figure: ", 0) == 0) std::printf("%s\n", text.c_str());
  }
  std::fflush(stdout);
  return pass;
}

int run_list(const std::string& path, int jobs, const std::string& only, const std::string& dir,
             const std::vector<std::string>& extra) {
  std::ifstream in(path);
  if (!in) {
    std::printf("error: cannot read %s\ntop: 0 passed, 1 failed\n", path.c_str());
    return 1;
  }
  std::vector<std::pair<Case, int>> cases;
  std::string line;
  int number = 0;
  int broken = 0;
  std::regex filter(only.empty() ? ".*" : only);
  while (std::getline(in, line)) {
    ++number;
    size_t start = line.find_first_not_of(" \t\r");
    if (start == std::string::npos || line[start] == '#') continue;
    Case c;
    std::string why;
    if (!top::parse_case(line, &c, &why)) {
      std::printf("FAIL %s:%d: %s\n", path.c_str(), number, why.c_str());
      ++broken;
      continue;
    }
    if (c.name.empty()) continue;
    for (const auto& word : extra) {
      if (word[0] == '+') {
        c.plusargs.push_back(word);
      } else {
        c.params[word.substr(0, word.find('='))] = word.substr(word.find('=') + 1);
      }
    }
    if (std::regex_search(c.name, filter)) cases.emplace_back(c, number);
  }
  mkdir(dir.c_str(), 0755);

  int passed = 0;
  int failed = broken;
  size_t next = 0;
  std::vector<Job> running;
  while (next < cases.size() || !running.empty()) {
    while (next < cases.size() && static_cast<int>(running.size()) < jobs) {
      Job job;
      job.c = cases[next].first;
      job.log = log_name(dir, job.c, cases[next].second);
      job.timeout = static_cast<int>(job.c.integer("timeout", 3000));
      job.start = std::chrono::steady_clock::now();
      std::fflush(stdout);
      pid_t pid = fork();
      if (pid == 0) {
        int fd = open(job.log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
        if (fd >= 0) {
          dup2(fd, 1);
          dup2(fd, 2);
          close(fd);
        }
        int rc = run_case(job.c);
        std::fflush(stdout);
        _exit(rc);
      }
      job.pid = pid;
      running.push_back(job);
      ++next;
    }
    bool reaped = false;
    for (size_t i = 0; i < running.size(); ++i) {
      int status = 0;
      pid_t done = waitpid(running[i].pid, &status, WNOHANG);
      bool timed_out = false;
      if (done == 0) {
        auto age = std::chrono::steady_clock::now() - running[i].start;
        if (age < std::chrono::seconds(running[i].timeout)) continue;
        kill(running[i].pid, SIGKILL);
        waitpid(running[i].pid, &status, 0);
        timed_out = true;
      }
      if (report_child(running[i], status, timed_out)) {
        ++passed;
      } else {
        ++failed;
      }
      running.erase(running.begin() + i);
      reaped = true;
      break;
    }
    if (!reaped) std::this_thread::sleep_for(std::chrono::milliseconds(20));
  }
  if (cases.empty() && broken == 0) {
    std::printf("error: no test in %s matches '%s'\n", path.c_str(), only.c_str());
    ++failed;
  }
  std::printf("top: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

void usage() {
  std::printf(
      "usage: sim --test NAME [--seed N] [KEY=VALUE ...] [+PLUSARG ...]\n"
      "       sim --list FILE [--jobs N] [--only REGEX] [--logs DIR] [KEY=VALUE ...]\n"
      "       sim --tests\n");
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  std::string list;
  std::string only;
  std::string logs = "logs";
  uint64_t seed = 1;
  int jobs = 1;
  std::vector<std::string> extra;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--test") {
      test = value();
    } else if (arg == "--seed") {
      seed = std::stoull(value(), nullptr, 0);
    } else if (arg == "--list") {
      list = value();
    } else if (arg == "--jobs") {
      jobs = std::max(1, std::stoi(value()));
    } else if (arg == "--only") {
      only = value();
    } else if (arg == "--logs") {
      logs = value();
    } else if (arg == "--tests") {
      for (const auto& entry : top::test_registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    } else if (arg[0] == '+' || arg.find('=') != std::string::npos) {
      extra.push_back(arg);
    } else {
      usage();
      return 2;
    }
  }
  if (!list.empty()) return run_list(list, jobs, only, logs, extra);
  if (test.empty()) {
    usage();
    return 2;
  }
  Case c;
  c.name = test;
  c.seed = seed;
  for (const auto& word : extra) {
    if (word[0] == '+') {
      c.plusargs.push_back(word);
    } else {
      c.params[word.substr(0, word.find('='))] = word.substr(word.find('=') + 1);
    }
  }
  int rc = run_case(c);
  std::printf("top: %d passed, %d failed\n", rc ? 0 : 1, rc ? 1 : 0);
  return rc;
}
