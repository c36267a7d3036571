// ============================================================================
// unit_known.h : expected failures of the unit benches
// ============================================================================

#ifndef UNIT_KNOWN_H
#define UNIT_KNOWN_H

#include <cctype>
#include <fstream>
#include <set>
#include <string>
#include <vector>

// Test names in the first column of the failing-test table of the known
// issues document, read as the test runner reads them
inline std::set<std::string> read_known_failures(const std::string& path) {
  std::set<std::string> known;
  std::ifstream file(path);
  std::vector<std::string> lines;
  for (std::string line; std::getline(file, line);) lines.push_back(line);
  bool in_section = false;
  std::string row;
  for (size_t i = 0; i < lines.size(); i++) {
    const std::string& line = lines[i];
    bool underline = i + 1 < lines.size() && !lines[i + 1].empty() &&
                     lines[i + 1].find_first_not_of('=') == std::string::npos;
    if (underline && line.find_first_not_of(' ') != std::string::npos) {
      std::string lower;
      for (char c : line) lower += std::tolower(static_cast<unsigned char>(c));
      in_section = lower.find("failing") != std::string::npos;
      continue;
    }
    if (!in_section) continue;
    size_t first = line.find("* - ");
    size_t second = line.find("  - ");
    if (first != std::string::npos && line.find_first_not_of(' ') == first) {
      row = line.substr(first + 4);
      while (!row.empty() && (row.back() == ' ' || row.back() == '`')) row.pop_back();
      while (!row.empty() && row.front() == '`') row.erase(row.begin());
    } else if (second != std::string::npos && !row.empty() && line.find_first_not_of(' ') == second + 2) {
      if (row != "Test") known.insert(row);
      row.clear();
    }
  }
  return known;
}

#endif
