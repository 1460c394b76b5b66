#ifndef EGB_CASE_FILE_H
#define EGB_CASE_FILE_H

#include <cstdint>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <vector>

namespace egb {

// one test case: "key: value" lines, '#' starts a comment, keys may repeat
class CaseFile {
 public:
  bool load(const std::string& path) {
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
      size_t hash = line.find('#');
      if (hash != std::string::npos) line.erase(hash);
      size_t colon = line.find(':');
      if (colon == std::string::npos) continue;
      std::string key = trim(line.substr(0, colon));
      std::string value = trim(line.substr(colon + 1));
      if (!key.empty()) entries_.emplace_back(key, value);
    }
    return true;
  }

  bool has(const std::string& key) const {
    for (const auto& entry : entries_)
      if (entry.first == key) return true;
    return false;
  }

  std::string get(const std::string& key, const std::string& fallback = "") const {
    for (const auto& entry : entries_)
      if (entry.first == key) return entry.second;
    return fallback;
  }

  int64_t number(const std::string& key, int64_t fallback = 0) const {
    if (!has(key)) return fallback;
    return std::strtoll(get(key).c_str(), nullptr, 0);
  }

  double real(const std::string& key, double fallback = 0.0) const {
    if (!has(key)) return fallback;
    return std::strtod(get(key).c_str(), nullptr);
  }

  std::vector<std::string> all(const std::string& key) const {
    std::vector<std::string> values;
    for (const auto& entry : entries_)
      if (entry.first == key) values.push_back(entry.second);
    return values;
  }

  static std::vector<std::string> words(const std::string& text) {
    std::istringstream stream(text);
    std::vector<std::string> result;
    std::string word;
    while (stream >> word) result.push_back(word);
    return result;
  }

  // "name=value" words of a line
  static std::map<std::string, std::string> pairs(const std::string& text) {
    std::map<std::string, std::string> result;
    for (const std::string& word : words(text)) {
      size_t equal = word.find('=');
      if (equal == std::string::npos) {
        result[word] = "1";
      } else {
        result[word.substr(0, equal)] = word.substr(equal + 1);
      }
    }
    return result;
  }

 private:
  static std::string trim(const std::string& text) {
    size_t first = text.find_first_not_of(" \t\r");
    if (first == std::string::npos) return "";
    size_t last = text.find_last_not_of(" \t\r");
    return text.substr(first, last - first + 1);
  }

  std::vector<std::pair<std::string, std::string>> entries_;
};

}  // namespace egb

#endif
