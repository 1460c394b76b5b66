#!/bin/sh
# make's shell during make ci: runs one recipe line and adds its CPU time
# (user and system of every process it waited for) to $CI_CPU_LOG, one line a
# recipe line: target, user, system, exit status

# $(shell) calls come without a target
case $1 in
  -c) exec /bin/sh "$@" ;;
esac
target=$1
shift
if [ -z "${CI_CPU_LOG:-}" ]; then
  exec /bin/sh "$@"
fi

/bin/sh "$@"
status=$?

# times must run in this shell, not in a command substitution
times > "$CI_CPU_LOG.$$"
{
  read -r _ _
  read -r user system
} < "$CI_CPU_LOG.$$"
rm -f "$CI_CPU_LOG.$$"
echo "$target $user $system $status" >> "$CI_CPU_LOG"
exit $status
