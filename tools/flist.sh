#!/usr/bin/env bash
# Print the source files of a file list, one per line, following -f
flist() {
  local list=$1
  if [ ! -f "$list" ]; then
    echo "ERROR: missing file list $list" >&2
    return 1
  fi
  local word next=""
  for word in $(sed -e 's://.*$::' "$list"); do
    if [ "$next" = "f" ]; then
      flist "$word" || return 1
      next=""
    elif [ "$word" = "-f" ]; then
      next="f"
    elif [ "${word#[-+]}" = "$word" ]; then
      if [ ! -f "$word" ]; then
        echo "ERROR: missing source $word (in $list)" >&2
        return 1
      fi
      echo "$word"
    fi
  done
}
