# Rapid recovery unit (rtl/recovery): lint top.
LINT_TOPS += dl_recovery_lint
LINT_FILES_dl_recovery_lint := rtl/hmr/hmr.f rtl/recovery/recovery.f
