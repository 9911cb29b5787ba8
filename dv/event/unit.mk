# Event unit and interrupt controller (rtl/event): lint top.
LINT_UNIT_TOPS += dl_event_lint
LINT_FILES_dl_event_lint := rtl/event/event.f
