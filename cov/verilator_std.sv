// Names the std package ahead of every other source. Verilator 5.052 loads its std package
// only when the parser meets a std name, and it misses process in a class that also holds a
// covergroup (the testbench's nk_coverage and nk_scoreboard), so without this file
// process::self() there is not found. The file holds no code to measure.
package nk_cov_std;
  typedef std::process process_t;
endpackage
