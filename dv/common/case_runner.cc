#include "case_runner.h"

#include <fcntl.h>
#include <signal.h>
#include <sys/stat.h>
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <fstream>
#include <regex>
#include <sstream>
#include <thread>

namespace sar_cases {

std::string Case::text(const std::string& key, const std::string& fallback) const {
  auto it = params.find(key);
  return it == params.end() ? fallback : it->second;
}

int64_t Case::integer(const std::string& key, int64_t fallback) const {
  auto it = params.find(key);
  if (it == params.end()) return fallback;
  size_t used = 0;
  int64_t value = std::stoll(it->second, &used, 0);
  if (used != it->second.size()) {
    throw Failure("parameter " + key + "=" + it->second + " is not an integer");
  }
  return value;
}

double Case::real(const std::string& key, double fallback) const {
  auto it = params.find(key);
  if (it == params.end()) return fallback;
  size_t used = 0;
  double value = std::stod(it->second, &used);
  if (used != it->second.size()) {
    throw Failure("parameter " + key + "=" + it->second + " is not a number");
  }
  return value;
}

std::string Case::line() const {
  std::string out = name + " " + std::to_string(seed);
  for (const auto& [key, value] : params) out += " " + key + "=" + value;
  for (const auto& arg : plusargs) out += " " + arg;
  return out;
}

bool parse_case(const std::string& line, Case* out, std::string* why) {
  std::istringstream words(line.substr(0, line.find('#')));
  std::string word;
  *out = Case();
  int position = 0;
  while (words >> word) {
    if (position == 0) {
      out->name = word;
    } else if (position == 1) {
      size_t used = 0;
      try {
        out->seed = std::stoull(word, &used, 0);
      } catch (...) {
        used = 0;
      }
      if (used != word.size()) {
        *why = "seed '" + word + "' is not a number";
        return false;
      }
    } else if (word[0] == '+') {
      out->plusargs.push_back(word);
    } else if (word.find('=') != std::string::npos && word.find('=') > 0) {
      out->params[word.substr(0, word.find('='))] = word.substr(word.find('=') + 1);
    } else {
      *why = "'" + word + "' is neither key=value nor a plusarg";
      return false;
    }
    ++position;
  }
  if (position == 1) {
    *why = "no seed";
    return false;
  }
  return true;
}

void add_extra(const std::vector<std::string>& extra, Case* c) {
  for (const auto& word : extra) {
    if (word[0] == '+') {
      c->plusargs.push_back(word);
    } else {
      c->params[word.substr(0, word.find('='))] = word.substr(word.find('=') + 1);
    }
  }
}

bool parse_command(int argc, char** argv, Command* out) {
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    bool valued = arg == "--test" || arg == "--seed" || arg == "--list" || arg == "--jobs" ||
                  arg == "--only" || arg == "--logs";
    if (valued && k + 1 >= argc) return false;
    if (arg == "--test") {
      out->test = argv[++k];
    } else if (arg == "--seed") {
      out->seed = std::stoull(argv[++k], nullptr, 0);
    } else if (arg == "--list") {
      out->list = argv[++k];
    } else if (arg == "--jobs") {
      out->jobs = std::max(1, std::stoi(argv[++k]));
    } else if (arg == "--only") {
      out->only = argv[++k];
    } else if (arg == "--logs") {
      out->logs = argv[++k];
    } else if (arg == "--tests") {
      out->names = true;
    } else if (arg == "--stop") {
      out->stop = true;
    } else if (arg[0] == '+' || arg.find('=') != std::string::npos) {
      out->extra.push_back(arg);
    } else {
      return false;
    }
  }
  return true;
}

Verdict report_case(const Finished& done, const std::string& keep) {
  std::ifstream in(done.log);
  std::string line;
  std::string verdict;
  std::vector<std::string> lines;
  int errors = 0;
  while (std::getline(in, line)) {
    if (line.rfind(keep, 0) == 0) lines.push_back(line);
    if (line.rfind("error: ", 0) == 0 && errors++ < 5) lines.push_back("  " + line);
    if (line.rfind("PASS ", 0) == 0 || line.rfind("FAIL ", 0) == 0) verdict = line;
  }
  bool pass = !done.timed_out && WIFEXITED(done.status) && WEXITSTATUS(done.status) == 0 &&
              verdict.rfind("PASS ", 0) == 0;
  const char* name = done.test.name.c_str();
  std::string seed = std::to_string(done.test.seed);
  if (pass) {
    std::printf("PASS %s %s\n", name, seed.c_str());
  } else if (done.timed_out) {
    std::printf("FAIL %s %s: no result after %d s, log %s\n", name, seed.c_str(), done.timeout,
                done.log.c_str());
  } else if (verdict.rfind("FAIL ", 0) == 0) {
    std::printf("%s (log %s)\n", verdict.c_str(), done.log.c_str());
  } else if (WIFSIGNALED(done.status)) {
    std::printf("FAIL %s %s: ended by signal %d, log %s\n", name, seed.c_str(),
                WTERMSIG(done.status), done.log.c_str());
  } else {
    std::printf("FAIL %s %s: no verdict, exit %d, log %s\n", name, seed.c_str(),
                WIFEXITED(done.status) ? WEXITSTATUS(done.status) : -1, done.log.c_str());
  }
  for (const auto& text : lines) {
    if (!pass || text.rfind(keep, 0) == 0) std::printf("%s\n", text.c_str());
  }
  std::fflush(stdout);
  return pass ? kPass : kFail;
}

namespace {

struct Job {
  Finished result;
  pid_t pid = 0;
  std::chrono::steady_clock::time_point start;
};

void summary(const Runner& runner, int passed, int failed, int unchecked) {
  std::printf("%s: %d passed, %d failed", runner.label.c_str(), passed, failed);
  if (runner.count_unchecked) std::printf(", %d not checked", unchecked);
  std::printf("\n");
}

pid_t start_case(const Runner& runner, const Job& job) {
  std::fflush(stdout);
  pid_t pid = fork();
  if (pid == 0) {
    int fd = open(job.result.log.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (fd >= 0) {
      dup2(fd, 1);
      dup2(fd, 2);
      close(fd);
    }
    int rc = runner.run(job.result.test);
    std::fflush(stdout);
    _exit(rc);
  }
  return pid;
}

}  // namespace

int run_list(const Runner& runner, const Command& command) {
  const std::string& path = command.list;
  std::ifstream in(path);
  if (!in) {
    std::printf("error: cannot read %s\n", path.c_str());
    summary(runner, 0, 1, 0);
    return 1;
  }

  // cases
  std::vector<std::pair<Case, int>> cases;
  std::string line;
  int number = 0;
  int broken = 0;
  std::regex filter(command.only.empty() ? ".*" : command.only);
  while (std::getline(in, line)) {
    ++number;
    size_t start = line.find_first_not_of(" \t\r");
    if (start == std::string::npos || line[start] == '#') continue;
    Case c;
    std::string why;
    if (!parse_case(line, &c, &why)) {
      std::printf("FAIL %s:%d: %s\n", path.c_str(), number, why.c_str());
      ++broken;
      continue;
    }
    if (c.name.empty()) continue;
    add_extra(command.extra, &c);
    if (std::regex_search(c.name, filter)) cases.emplace_back(c, number);
  }
  mkdir(command.logs.c_str(), 0755);

  // one process a case
  int passed = 0;
  int failed = broken;
  int unchecked = 0;
  size_t next = 0;
  std::vector<Job> running;
  while (next < cases.size() || !running.empty()) {
    // with --stop no case starts after a failure, as for a mutant, which one failure kills
    while (next < cases.size() && static_cast<int>(running.size()) < command.jobs &&
           !(command.stop && failed > 0)) {
      const auto& [c, at] = cases[next];
      Job job;
      job.result.test = c;
      job.result.log = command.logs + "/" + std::to_string(at) + "_" + c.name + "_" +
                       std::to_string(c.seed) + ".log";
      job.result.timeout = static_cast<int>(c.integer("timeout", runner.timeout));
      job.start = std::chrono::steady_clock::now();
      job.pid = start_case(runner, job);
      running.push_back(job);
      ++next;
    }

    bool reaped = false;
    for (size_t k = 0; k < running.size(); ++k) {
      Job& job = running[k];
      if (waitpid(job.pid, &job.result.status, WNOHANG) == 0) {
        auto age = std::chrono::steady_clock::now() - job.start;
        if (job.result.timeout <= 0 || age < std::chrono::seconds(job.result.timeout)) continue;
        kill(job.pid, SIGKILL);
        waitpid(job.pid, &job.result.status, 0);
        job.result.timed_out = true;
      }
      Verdict verdict = runner.report(job.result);
      if (verdict == kPass) {
        ++passed;
      } else if (verdict == kNotChecked) {
        ++unchecked;
      } else {
        ++failed;
      }
      running.erase(running.begin() + k);
      reaped = true;
      break;
    }
    if (!reaped) std::this_thread::sleep_for(std::chrono::milliseconds(20));
    if (command.stop && failed > 0 && running.empty()) break;
  }

  if (next < cases.size()) {
    std::printf("stopped after a failure, %zu cases not run\n", cases.size() - next);
  }

  if (cases.empty() && broken == 0) {
    std::printf("error: no case of %s matches '%s'\n", path.c_str(), command.only.c_str());
    ++failed;
  }
  summary(runner, passed, failed, unchecked);
  return failed || unchecked ? 1 : 0;
}

}  // namespace sar_cases
