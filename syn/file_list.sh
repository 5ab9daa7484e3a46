#!/usr/bin/env bash
# ============================================================================
# file_list.sh
# Source files of one top for synthesis and layout
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=$1

expand() {
  local line
  while read -r line || [[ -n $line ]]; do
    case $line in
      '' | '#'* | '//'*) ;;
      '-f '*) expand "$root/${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done <"$1"
}

# Unit lists leave the shared wrappers out, and the macro tiling is read only
# for synthesis.
{
  expand "$root/rtl/$top.f"
  expand "$root/rtl/ofg_common.f"
  echo rtl/common/ofg_ram_sp_macro.v
  echo rtl/common/ofg_ram_1r1w_macro.v
} | awk -v root="$root" '!seen[$0]++ { print root "/" $0 }'
