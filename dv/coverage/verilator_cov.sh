#!/bin/sh
# Coverage build that swaps in cov_main.cpp, so that every run writes its own
# data file.
real=${OVF_VERILATOR:?OVF_VERILATOR must name the real verilator}
here=$(dirname "$(readlink -f "$0")")
main=$here/cov_main.cpp

# Lint and other non-building calls pass through
case " $* " in
  *" --binary "*) ;;
  *) exec "$real" "$@" ;;
esac

top=
prefix=
next=
for arg do
  shift
  case $next in
    top) top=$arg ;;
    prefix) prefix=$arg ;;
  esac
  next=
  case $arg in
    --top-module | --top) next=top ;;
    --prefix) next=prefix ;;
  esac
  if [ "$arg" = --binary ]; then
    set -- "$@" --cc --exe --build --timing
  else
    set -- "$@" "$arg"
  fi
done
[ -n "$top" ] || { echo "FAIL verilator_cov.sh needs --top-module" >&2; exit 1; }
[ -n "$prefix" ] || prefix=V$top

exec "$real" --coverage-line --coverage-user -CFLAGS "-DOVF_COV_TOP=$prefix" "$@" "$main"
