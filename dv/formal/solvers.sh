#!/usr/bin/env bash
# Solvers of SymbiYosys setups

# Print the program that each engine line of the given files calls, once each
awk '
  /^\[/ { engines = ($0 == "[engines]"); next }
  !engines || NF == 0 || /^#/ { next }
  {
    sub(/^[^ ]+:[ \t]+/, "")
    n = split($0, word, /[ \t]+/)
    if (word[1] == "smtbmc") {
      solver = "yices"
      for (i = 2; i <= n; i++) if (word[i] !~ /^-/) { solver = word[i]; break }
      print (solver == "yices") ? "yices-smt2" : solver
    } else if (word[1] == "abc") {
      print "yosys-abc"
    } else if (word[1] == "aiger" || word[1] == "btor") {
      print word[2]
    }
  }
' "$@" | sort -u
