#ifndef ALP_OPTIONS_H
#define ALP_OPTIONS_H

#include <cstdlib>
#include <map>
#include <string>
#include <vector>

// Command line options of the testbench, --name=value or --name value
struct Options {
  std::map<std::string, std::string> values;
  std::vector<std::string> bad;
  bool has(const std::string& k) const { return values.count(k) != 0; }
  std::string str(const std::string& k, const std::string& d) const { return has(k) ? values.at(k) : d; }
  double num(const std::string& k, double d) const { return has(k) ? std::atof(values.at(k).c_str()) : d; }
};

#endif
