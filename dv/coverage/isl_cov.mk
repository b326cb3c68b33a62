# Coverage build settings

# Test program of the top level at -O0
# It is one coroutine of about 30 MB, which takes far longer to compile with optimization
# than all of its runs take unoptimized. The precompiled header was made at the other level,
# so these files read the header itself.
$(VM_PREFIX)_isl_llc_tests%.o: private override OPT_FAST := -O0
$(VM_PREFIX)_isl_llc_tests%.o: private override VK_PCH_I_FAST := -include $(VM_PREFIX)__pch.h
