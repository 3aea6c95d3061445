// Unit benches are built without optimization, since their tests take about a second each.
// The egress queue bench, whose tests are inlined into one process of some 80,000 lines of
// C++, took over ten minutes to compile at -O1 on a busy machine and four at -O0.
-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
