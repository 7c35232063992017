// Configuration file, random numbers and failure log of the top-level harness
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

namespace msh_tb {

// Key-value file written by the stimulus generator, one "key value" pair per line
class Config {
 public:
  bool load(const std::string& path) {
    std::ifstream in(path);
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
      if (line.empty() || line[0] == '#') continue;
      std::istringstream fields(line);
      std::string key, value;
      fields >> key;
      std::getline(fields, value);
      size_t first = value.find_first_not_of(' ');
      values_[key] = first == std::string::npos ? "" : value.substr(first);
    }
    return true;
  }
  bool has(const std::string& key) const { return values_.count(key) != 0; }
  std::string str(const std::string& key) const {
    auto it = values_.find(key);
    if (it == values_.end()) {
      std::fprintf(stderr, "FAIL config: missing key %s\n", key.c_str());
      std::exit(2);
    }
    return it->second;
  }
  int64_t integer(const std::string& key) const { return std::stoll(str(key), nullptr, 0); }
  int64_t integer(const std::string& key, int64_t fallback) const {
    return has(key) ? integer(key) : fallback;
  }
  double real(const std::string& key, double fallback) const {
    return has(key) ? std::stod(str(key)) : fallback;
  }
  std::vector<int64_t> list(const std::string& key) const {
    std::vector<int64_t> out;
    if (!has(key)) return out;
    std::istringstream fields(str(key));
    int64_t v;
    while (fields >> v) out.push_back(v);
    return out;
  }

 private:
  std::map<std::string, std::string> values_;
};

// xorshift64*, fixed seed per test
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed ? seed : 0x9E3779B97F4A7C15ull) {}
  uint64_t next() {
    state_ ^= state_ >> 12;
    state_ ^= state_ << 25;
    state_ ^= state_ >> 27;
    return state_ * 0x2545F4914F6CDD1Dull;
  }
  double uniform() { return (next() >> 11) * (1.0 / 9007199254740992.0); }

 private:
  uint64_t state_;
};

// Failures are counted and the first few are printed with their cycle
class Log {
 public:
  void fail(uint64_t cycle, const char* format, ...) {
    ++failures_;
    if (failures_ > kPrintLimit) return;
    va_list args;
    va_start(args, format);
    std::fprintf(stderr, "FAIL @%llu: ", static_cast<unsigned long long>(cycle));
    std::vfprintf(stderr, format, args);
    std::fprintf(stderr, "\n");
    va_end(args);
  }
  void note(uint64_t cycle, const char* format, ...) {
    va_list args;
    va_start(args, format);
    std::printf("@%llu: ", static_cast<unsigned long long>(cycle));
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  uint64_t failures() const { return failures_; }

 private:
  static constexpr uint64_t kPrintLimit = 40;
  uint64_t failures_ = 0;
};

}  // namespace msh_tb
