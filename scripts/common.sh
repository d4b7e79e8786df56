# shellcheck shell=bash
# Job slots shared by every step of a run, in the fifo protocol of GNU make 4.4, so that the compiler
# jobs of the Verilator makefiles draw from the same slots as simulations and proofs.
# A caller holds one slot while it runs a sub-make, which uses it as its implicit slot.

jobserver_init() {
  local slots=$1 fifo
  case " ${MAKEFLAGS:-} " in
    *" --jobserver-auth=fifo:"*)
      fifo=${MAKEFLAGS##*--jobserver-auth=fifo:}
      fifo=${fifo%% *}
      exec {JOBSERVER_FD}<> "$fifo"
      ;;
    *)
      fifo=$(mktemp -u "${TMPDIR:-/tmp}/lds_jobs.XXXXXX")
      mkfifo "$fifo" || return 1
      exec {JOBSERVER_FD}<> "$fifo"
      head -c "$slots" /dev/zero | tr '\0' + >&"$JOBSERVER_FD"
      export MAKEFLAGS="-j$slots --jobserver-auth=fifo:$fifo"
      JOBSERVER_FIFO=$fifo
      ;;
  esac
  export MAKEFLAGS
}

jobserver_done() {
  [ -n "${JOBSERVER_FIFO:-}" ] && rm -f "$JOBSERVER_FIFO"
}

slot_take() {
  local token
  read -r -n 1 -u "$JOBSERVER_FD" token
}

slot_give() {
  printf + >&"$JOBSERVER_FD"
}

# run a command in one slot
in_slot() {
  local rc
  slot_take
  "$@"
  rc=$?
  slot_give
  return $rc
}

# inputs of a folder's vectors, so that a later run can tell whether they still hold
vector_key() {
  local dir=$1
  find "$dir" dv/model dv/tests -name '*.py' -o -name '*.json' | sort | xargs cat | md5sum | cut -c1-12
}

# run a command and add a row of label, wall and cpu seconds and load to a times file
timed() {
  local file=$1 label=$2 sample rc
  shift 2
  sample=$(mktemp)
  /usr/bin/time -f '%e %U %S' -o "$sample" "$@"
  rc=$?
  awk -v label="$label" -v load="$(cut -d' ' -f1 /proc/loadavg)" \
    'END { if (NF == 3) printf "%s\t%.1f\t%.1f\t%s\n", label, $1, $2 + $3, load }' "$sample" >> "$file"
  rm -f "$sample"
  return $rc
}
