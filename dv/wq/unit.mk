# Work-queue dispatcher (rtl/wq): lint top.
LINT_UNIT_TOPS += dl_wq_lint
LINT_FILES_dl_wq_lint := rtl/wq/wq.f rtl/common/tech_models.f
