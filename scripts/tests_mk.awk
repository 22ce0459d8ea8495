# Make rules for the top-level tests of a test list (name, plusargs, build)
BEGIN {
  builds["default"]
  builds["no_predecode"]
  builds["no_erasure"]
  builds["no_stats"]
  bad = ""
}

{ sub(/#.*/, "") }

NF == 0 { next }

{
  name = $1
  build = $NF
  if (NF < 2 || !(build in builds) || (name in seen) || name !~ /^[A-Za-z0-9_]+$/) {
    bad = bad " " NR
    next
  }
  seen[name]
  args = ""
  for (i = 2; i < NF; i++) {
    arg = $i
    gsub(/\$/, "$$", arg)
    args = args " " arg
  }
  result = B "/test/results/top_" name ".result"
  printf "TOP_RESULTS += %s\n", result
  if (args ~ / \+LONG( |$)/ && LONG != 1) {
    printf "%s:\n", result
    printf "\techo 'SKIP top_%s: long run, only with make test LONG=1' > $@\n\n", name
    next
  }
  printf "%s: %s/test/top_%s/build.done\n", result, B, build
  printf "\tscripts/run_test.sh $@ %s/test/top_%s%s\n\n", B, build, args
}

END { printf "TEST_LIST_BAD :=%s\n", bad }
