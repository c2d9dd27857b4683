#include "tb.h"

int main(int argc, char** argv) { return pcp::run_tests("top", argc, argv); }
