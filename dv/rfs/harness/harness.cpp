#include <fcntl.h>
#include <signal.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstdio>
#include <fstream>
#include <regex>
#include <string>
#include <thread>
#include <vector>

#include "bench.h"

using rfs_top::Bench;
using rfs_top::Case;

namespace {

int run_case(const Case& c) {
  auto& registry = rfs_top::test_registry();
  auto it = registry.find(c.name);
  const auto seed = static_cast<unsigned long long>(c.seed);
  if (it == registry.end()) {
    std::printf("FAIL %s %llu: no such test\n", c.name.c_str(), seed);
    return 1;
  }
  std::printf("test: %s\n", c.line().c_str());
  std::fflush(stdout);
  bool pass = false;
  std::string first;
  try {
    Bench bench(c);
    try {
      it->second(bench);
    } catch (const rfs_top::Failure& failure) {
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

struct Job {
  Case c;
  pid_t pid = 0;
  std::string log;
  std::chrono::steady_clock::time_point begun;
  int timeout = 0;
};

bool report_child(const Job& job, int status, bool timed_out) {
  std::ifstream in(job.log);
  std::string line;
  std::string verdict;
  std::vector<std::string> keep;
  int errors = 0;
  while (std::getline(in, line)) {
    if (line.rfind("target ", 0) == 0) keep.push_back(line);
    if (line.rfind("error: ", 0) == 0 && errors++ < 5) keep.push_back("  " + line);
    if (line.rfind("PASS ", 0) == 0 || line.rfind("FAIL ", 0) == 0) verdict = line;
  }
  bool pass = !timed_out && WIFEXITED(status) && WEXITSTATUS(status) == 0 &&
              verdict.rfind("PASS ", 0) == 0;
  const char* name = job.c.name.c_str();
  const auto seed = static_cast<unsigned long long>(job.c.seed);
  if (pass) {
    std::printf("PASS %s %llu\n", name, seed);
  } else if (timed_out) {
    std::printf("FAIL %s %llu: no result after %d s, log %s\n", name, seed, job.timeout,
                job.log.c_str());
  } else if (!verdict.empty()) {
    std::printf("%s (log %s)\n", verdict.c_str(), job.log.c_str());
  } else if (WIFSIGNALED(status)) {
    std::printf("FAIL %s %llu: ended by signal %d, log %s\n", name, seed, WTERMSIG(status),
                job.log.c_str());
  } else {
    std::printf("FAIL %s %llu: no verdict, log %s\n", name, seed, job.log.c_str());
  }
  for (const auto& text : keep) {
    if (!pass || text.rfind("target ", 0) == 0) std::printf("%s\n", text.c_str());
  }
  std::fflush(stdout);
  return pass;
}

int run_list(const std::string& path, int jobs, const std::string& only, const std::string& dir,
             const std::vector<std::string>& extra) {
  std::ifstream in(path);
  if (!in) {
    std::printf("error: cannot read %s\nrfs top: 0 passed, 1 failed\n", path.c_str());
    return 1;
  }
  std::vector<std::pair<Case, int>> cases;
  std::string line;
  int number = 0;
  int broken = 0;
  std::regex filter(only.empty() ? ".*" : only);
  while (std::getline(in, line)) {
    ++number;
    Case c;
    std::string why;
    if (!rfs_top::parse_case(line, &c, &why)) {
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
      job.log = dir + "/" + std::to_string(cases[next].second) + "_" + job.c.name + "_" +
                std::to_string(job.c.seed) + ".log";
      job.timeout = static_cast<int>(job.c.integer("timeout", 600));
      job.begun = std::chrono::steady_clock::now();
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
    for (size_t k = 0; k < running.size(); ++k) {
      int status = 0;
      bool timed_out = false;
      if (waitpid(running[k].pid, &status, WNOHANG) == 0) {
        auto age = std::chrono::steady_clock::now() - running[k].begun;
        if (age < std::chrono::seconds(running[k].timeout)) continue;
        kill(running[k].pid, SIGKILL);
        waitpid(running[k].pid, &status, 0);
        timed_out = true;
      }
      if (report_child(running[k], status, timed_out)) {
        ++passed;
      } else {
        ++failed;
      }
      running.erase(running.begin() + k);
      reaped = true;
      break;
    }
    if (!reaped) std::this_thread::sleep_for(std::chrono::milliseconds(20));
  }
  if (cases.empty() && broken == 0) {
    std::printf("error: no case of %s matches '%s'\n", path.c_str(), only.c_str());
    ++failed;
  }
  std::printf("rfs top: %d passed, %d failed\n", passed, failed);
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
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    auto value = [&]() -> std::string {
      if (k + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++k];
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
      for (const auto& entry : rfs_top::test_registry()) std::printf("%s\n", entry.first.c_str());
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
  return run_case(c);
}
