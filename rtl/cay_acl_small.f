-F cay_acl_min.f
-GBanks=1
-GBankRules=16
-GTrieWords=64
-GTrieResults=256
