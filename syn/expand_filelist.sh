#!/bin/sh
# Print the source files of a Verilator-style file list, following nested -f lists
expand() {
  while read -r first second; do
    case "$first" in
      -f) expand "$second" ;;
      "" | //* | +* | -*) ;;
      *) echo "$PWD/$first" ;;
    esac
  done < "$1"
}
expand "$1"
