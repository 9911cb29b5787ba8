# Debug module (rtl/debug): lint tops of the module and of the scratchpad merge.
LINT_UNIT_TOPS += dl_debug_lint
LINT_FILES_dl_debug_lint := rtl/debug/debug.f
