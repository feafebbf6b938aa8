BUILD ?= build

MURPHI_RUN := BUILD=$(BUILD) bash dv/murphi/run.sh

.PHONY: model

# each model must pass, and a copy with one of its rules undone must fail
# with the named property
model:
	$(MURPHI_RUN) agree
	$(MURPHI_RUN) agree CheckCycle false "running tiles agree with the manager on mode and bank"
	$(MURPHI_RUN) agree SnapshotOnce false "report copy not the level at the cut-off"
	$(MURPHI_RUN) agree StoppedSwitchBank false "running tiles agree with the manager on mode and bank"
	$(MURPHI_RUN) agree RejoinFromDecision false "tile heard the decision but does not run in the next cycle"
	$(MURPHI_RUN) commit_pipe
	$(MURPHI_RUN) commit_pipe MinCommitDistance 1 "roots fetched for another bank or mode"
	$(MURPHI_RUN) commit_pipe ProtectPendingBank false "APB writes the bank armed for the next boundary"
	$(MURPHI_RUN) commit_pipe RejoinMargin false "branch pipeline overran the boundary"
