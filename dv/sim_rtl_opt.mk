# the model's evaluation at SIM_RTL_OPT, while the coroutines of the test code and the run-once files
# stay at -O0
RTL_OBJS := $(shell ls *.cpp | grep -v __Slow | xargs grep -L VlCoroutine | sed 's/\.cpp$$/.o/')

# A header precompiled at -O0 is refused at any other level, so these files get one of their own.
$(VK_PCH_H).rtl.gch: $(VK_PCH_H)
	$(CXX) $(SIM_RTL_OPT) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@

$(RTL_OBJS): $(VK_PCH_H).rtl.gch
$(RTL_OBJS): override OPT_FAST = $(SIM_RTL_OPT)
$(RTL_OBJS): override VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H).rtl
